// Two link ends with an open failing period

module tlr_fv_deep #(
    parameter RESPONSE_BOUND = 80,
    // The reach tasks hold off faults until end B has delivered this many
    // flits, which shortens their search and keeps every trace they find
    // a trace of the proof tasks
    parameter FAULTS_FROM = 0,
    // Turn the channel quiet by this cycle at the latest, where 0 leaves the
    // failing period open
    parameter FAULT_CYCLES = 0,
    // Set to 0 to send zero payloads, for a task that leaves out P1
    parameter TAGGED = 1
) (
    input wire clk,

    // Packers
    input wire offer_a,
    input wire offer_b,

    // Channel faults and PHY
    input wire drop_ab,
    input wire drop_ba,
    input wire corrupt_ab,
    input wire corrupt_ba,
    input wire stall_a,
    input wire stall_b,
    input wire retrain_done_a,
    input wire retrain_done_b,
    input wire quiet_now
);

  localparam SEQ_W = 4;
  localparam WINDOW = 4;
  localparam [3:0] TYPE_PROTOCOL = 4'h1;
  localparam [2:0] LINK_ACTIVE = 3'd2;
  localparam [2:0] LINK_FATAL = 3'd4;
  localparam [2:0] SRC_REPLAY = 3'd3;
  localparam [11:0] REG_RETRY_TIMEOUT = 12'h008;
  localparam [11:0] REG_INIT_TIMEOUT = 12'h00C;
  localparam [31:0] RETRY_TIMEOUT = 32'd16;
  localparam [31:0] INIT_TIMEOUT = 32'd48;

  // Reset in the first cycle only, and count cycles
  reg rst_n = 1'b0;
  reg [7:0] cycle_reg = 8'd0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
    if (cycle_reg != 8'hFF) cycle_reg <= cycle_reg + 8'd1;
  end

  // Let the channel fail from reset for as long as the solver likes, then
  // keep it quiet for good. Inputs are gated rather than assumed, so that the
  // quiet cycles see constants.
  reg quiet_reg;
  reg [7:0] delivered_b_reg;

  wire ended = FAULT_CYCLES != 0 && cycle_reg >= FAULT_CYCLES;
  wire quiet = rst_n && (quiet_reg || quiet_now || ended);
  wire failing = !quiet && delivered_b_reg >= FAULTS_FROM;

  always @(posedge clk) begin
    if (!rst_n) quiet_reg <= 1'b0;
    else quiet_reg <= quiet;
  end

  wire retrain_req_a;
  wire retrain_req_b;
  wire ready_a = !(failing && stall_a);
  wire ready_b = !(failing && stall_b);
  wire done_a = retrain_req_a && (!failing || retrain_done_a);
  wire done_b = retrain_req_b && (!failing || retrain_done_b);

  // Program short timeouts on both ends after reset
  reg [2:0] apb_step_reg;
  wire apb_busy = rst_n && apb_step_reg < 3'd4;
  wire apb_access = apb_step_reg[0];
  wire [11:0] apb_addr = apb_step_reg[1] ? REG_INIT_TIMEOUT : REG_RETRY_TIMEOUT;
  wire [31:0] apb_data = apb_step_reg[1] ? INIT_TIMEOUT : RETRY_TIMEOUT;

  always @(posedge clk) begin
    if (!rst_n) apb_step_reg <= 3'd0;
    else if (apb_busy) apb_step_reg <= apb_step_reg + 3'd1;
  end

  // Offer tagged flits from both packers, numbered in acceptance order
  reg [1:0] beat_a_reg;
  reg [1:0] beat_b_reg;
  reg [7:0] accepted_a_reg;
  reg [7:0] accepted_b_reg;
  wire tx_valid_a = offer_a || beat_a_reg != 2'd0;
  wire tx_valid_b = offer_b || beat_b_reg != 2'd0;
  wire tx_sof_a = beat_a_reg == 2'd0;
  wire tx_sof_b = beat_b_reg == 2'd0;
  wire tx_ready_a;
  wire tx_ready_b;
  wire [7:0] tag_a = TAGGED && tx_sof_a ? accepted_a_reg : 8'd0;
  wire [7:0] tag_b = TAGGED && tx_sof_b ? accepted_b_reg : 8'd0;
  wire [511:0] tx_data_a = {472'd0, tag_a, 32'd0};
  wire [511:0] tx_data_b = {472'd0, tag_b, 32'd0};
  wire take_a = tx_valid_a && tx_ready_a;
  wire take_b = tx_valid_b && tx_ready_b;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_a_reg <= 2'd0;
      beat_b_reg <= 2'd0;
      accepted_a_reg <= 8'd0;
      accepted_b_reg <= 8'd0;
    end else begin
      if (take_a) beat_a_reg <= beat_a_reg + 2'd1;
      if (take_b) beat_b_reg <= beat_b_reg + 2'd1;
      if (take_a && tx_sof_a) accepted_a_reg <= accepted_a_reg + 8'd1;
      if (take_b && tx_sof_b) accepted_b_reg <= accepted_b_reg + 8'd1;
    end
  end

  // Channels
  wire [511:0] phy_tx_data_a;
  wire [511:0] phy_tx_data_b;
  wire phy_tx_sof_a;
  wire phy_tx_sof_b;
  wire phy_tx_valid_a;
  wire phy_tx_valid_b;
  wire [511:0] chan_data_ab;
  wire [511:0] chan_data_ba;
  wire chan_sof_ab;
  wire chan_sof_ba;
  wire chan_valid_ab;
  wire chan_valid_ba;

  tlr_fv_channel u_chan_ab (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_data  (phy_tx_data_a),
      .in_sof   (phy_tx_sof_a),
      .in_valid (phy_tx_valid_a && ready_a),
      .drop     (failing && drop_ab),
      .corrupt  (failing && corrupt_ab),
      .out_data (chan_data_ab),
      .out_sof  (chan_sof_ab),
      .out_valid(chan_valid_ab)
  );

  tlr_fv_channel u_chan_ba (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_data  (phy_tx_data_b),
      .in_sof   (phy_tx_sof_b),
      .in_valid (phy_tx_valid_b && ready_b),
      .drop     (failing && drop_ba),
      .corrupt  (failing && corrupt_ba),
      .out_data (chan_data_ba),
      .out_sof  (chan_sof_ba),
      .out_valid(chan_valid_ba)
  );

  // Link ends
  wire [511:0] rx_data_a;
  wire [511:0] rx_data_b;
  wire rx_sof_a;
  wire rx_sof_b;
  wire rx_valid_a;
  wire rx_valid_b;

  tlr_top #(
      .SEQ_W (SEQ_W),
      .WINDOW(WINDOW)
  ) u_a (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tx_data       (tx_data_a),
      .s_tx_sof        (tx_sof_a),
      .s_tx_valid      (tx_valid_a),
      .s_tx_ready      (tx_ready_a),
      .m_phy_tx_data   (phy_tx_data_a),
      .m_phy_tx_sof    (phy_tx_sof_a),
      .m_phy_tx_valid  (phy_tx_valid_a),
      .m_phy_tx_ready  (ready_a),
      .s_phy_rx_data   (chan_data_ba),
      .s_phy_rx_sof    (chan_sof_ba),
      .s_phy_rx_valid  (chan_valid_ba),
      .m_rx_data       (rx_data_a),
      .m_rx_sof        (rx_sof_a),
      .m_rx_valid      (rx_valid_a),
      .phy_link_up     (1'b1),
      .phy_retrain_done(done_a),
      .phy_retrain_req (retrain_req_a),
      .s_apb_psel      (apb_busy),
      .s_apb_penable   (apb_access),
      .s_apb_pwrite    (1'b1),
      .s_apb_paddr     (apb_addr),
      .s_apb_pwdata    (apb_data),
      .s_apb_pstrb     (4'hF),
      .s_apb_pprot     (3'd0),
      .s_apb_prdata    (),
      .s_apb_pready    (),
      .s_apb_pslverr   (),
      .irq             ()
  );

  tlr_top #(
      .SEQ_W (SEQ_W),
      .WINDOW(WINDOW)
  ) u_b (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tx_data       (tx_data_b),
      .s_tx_sof        (tx_sof_b),
      .s_tx_valid      (tx_valid_b),
      .s_tx_ready      (tx_ready_b),
      .m_phy_tx_data   (phy_tx_data_b),
      .m_phy_tx_sof    (phy_tx_sof_b),
      .m_phy_tx_valid  (phy_tx_valid_b),
      .m_phy_tx_ready  (ready_b),
      .s_phy_rx_data   (chan_data_ab),
      .s_phy_rx_sof    (chan_sof_ab),
      .s_phy_rx_valid  (chan_valid_ab),
      .m_rx_data       (rx_data_b),
      .m_rx_sof        (rx_sof_b),
      .m_rx_valid      (rx_valid_b),
      .phy_link_up     (1'b1),
      .phy_retrain_done(done_b),
      .phy_retrain_req (retrain_req_b),
      .s_apb_psel      (apb_busy),
      .s_apb_penable   (apb_access),
      .s_apb_pwrite    (1'b1),
      .s_apb_paddr     (apb_addr),
      .s_apb_pwdata    (apb_data),
      .s_apb_pstrb     (4'hF),
      .s_apb_pprot     (3'd0),
      .s_apb_prdata    (),
      .s_apb_pready    (),
      .s_apb_pslverr   (),
      .irq             ()
  );

  wire [2:0] state_a = u_a.link_state;
  wire [2:0] state_b = u_b.link_state;
  wire fatal = state_a == LINK_FATAL || state_b == LINK_FATAL;
  wire injecting = u_a.inject_ecc_single || u_a.inject_ecc_double || u_b.inject_ecc_single ||
      u_b.inject_ecc_double;

  // Count deliveries
  reg [7:0] delivered_a_reg;

  wire deliver_a = rx_valid_a && rx_sof_a;
  wire deliver_b = rx_valid_b && rx_sof_b;

  always @(posedge clk) begin
    if (!rst_n) begin
      delivered_a_reg <= 8'd0;
      delivered_b_reg <= 8'd0;
    end else begin
      if (deliver_a) delivered_a_reg <= delivered_a_reg + 8'd1;
      if (deliver_b) delivered_b_reg <= delivered_b_reg + 8'd1;
    end
  end

  // Check each delivery for its tag, type and number
  wire [7:0] pending_a = accepted_a_reg - delivered_b_reg;
  wire [7:0] pending_b = accepted_b_reg - delivered_a_reg;
  wire order_ab = rx_data_b[39:32] == delivered_b_reg && rx_data_b[3:0] == TYPE_PROTOCOL &&
      rx_data_b[4+:SEQ_W] == delivered_b_reg[SEQ_W-1:0] && pending_a != 8'd0;
  wire order_ba = rx_data_a[39:32] == delivered_a_reg && rx_data_a[3:0] == TYPE_PROTOCOL &&
      rx_data_a[4+:SEQ_W] == delivered_a_reg[SEQ_W-1:0] && pending_b != 8'd0;

  // Time the oldest flit owed to each end in quiet cycles. The count starts
  // at the later of the first quiet cycle, the flit's acceptance and the
  // delivery of the flit ahead of it.
  reg [7:0] wait_ab_reg;
  reg [7:0] wait_ba_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_ab_reg <= 8'd0;
      wait_ba_reg <= 8'd0;
    end else begin
      if (!quiet || deliver_b || pending_a == 8'd0) wait_ab_reg <= 8'd0;
      else if (wait_ab_reg != 8'hFF) wait_ab_reg <= wait_ab_reg + 8'd1;
      if (!quiet || deliver_a || pending_b == 8'd0) wait_ba_reg <= 8'd0;
      else if (wait_ba_reg != 8'hFF) wait_ba_reg <= wait_ba_reg + 8'd1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      deep_no_injection : assert (!injecting);
      if (!fatal) begin
        if (deliver_b) p1_order_ab : assert (order_ab);
        if (deliver_a) p1_order_ba : assert (order_ba);
        p7_response_ab : assert (wait_ab_reg < RESPONSE_BOUND);
        p7_response_ba : assert (wait_ba_reg < RESPONSE_BOUND);
      end
    end
  end

  // Witness a delivery after the numbers wrap, and a replay after the wrap
  // that answers a request and ends in a delivery
  reg asked_after_wrap_reg;
  reg replay_after_wrap_reg;

  wire asked_a = u_a.rx_retry_req && state_a == LINK_ACTIVE;
  wire replay_a = u_a.tx_boundary && u_a.tx_sel == SRC_REPLAY;

  always @(posedge clk) begin
    if (!rst_n) begin
      asked_after_wrap_reg  <= 1'b0;
      replay_after_wrap_reg <= 1'b0;
    end else begin
      if (asked_a && delivered_b_reg >= 8'd16 && pending_a != 8'd0) asked_after_wrap_reg <= 1'b1;
      if (asked_after_wrap_reg && replay_a) replay_after_wrap_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !fatal) begin
      w_wrap_delivery : assert (!(deliver_b && delivered_b_reg == 8'd16));
      w_wrap_retry : assert (!(deliver_b && replay_after_wrap_reg));
    end
  end

endmodule
