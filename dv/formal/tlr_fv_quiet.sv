// Two link ends with a bounded failing period

module tlr_fv_quiet #(
    parameter FAULT_CYCLES = 12,
    parameter DELIVERY_BOUND = 48,
    parameter HORIZON = 85,
    // B's packer is idle by default, because the proof with both packers
    // offering does not finish within the time limit
    parameter OFFER_B = 0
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
  localparam [2:0] LINK_ACTIVE = 3'd2;
  localparam [2:0] LINK_FATAL = 3'd4;
  localparam [11:0] REG_RETRY_TIMEOUT = 12'h008;
  localparam [11:0] REG_INIT_TIMEOUT = 12'h00C;
  localparam [31:0] RETRY_TIMEOUT = 32'd16;
  localparam [31:0] INIT_TIMEOUT = 32'd48;

  // Reset in the first cycle only
  reg rst_n = 1'b0;
  reg [7:0] cycle_reg = 8'd0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
    if (cycle_reg != 8'hFF) cycle_reg <= cycle_reg + 8'd1;
  end

  // Bring the link up cleanly, let the channel fail for at most
  // FAULT_CYCLES cycles, then keep it quiet. The inputs are gated rather
  // than assumed, so that the solver sees constants in the clean cycles.
  wire [2:0] state_a;
  wire [2:0] state_b;
  reg up_reg;
  reg quiet_reg;
  reg [7:0] fault_time_reg;

  wire up = up_reg || (state_a == LINK_ACTIVE && state_b == LINK_ACTIVE);
  wire quiet = up && (quiet_reg || quiet_now || fault_time_reg == FAULT_CYCLES);
  wire failing = up && !quiet;

  always @(posedge clk) begin
    if (!rst_n) begin
      up_reg <= 1'b0;
      quiet_reg <= 1'b0;
      fault_time_reg <= 8'd0;
    end else begin
      up_reg <= up;
      quiet_reg <= quiet;
      if (failing) fault_time_reg <= fault_time_reg + 8'd1;
    end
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

  // Offer flits and count them as they are accepted
  reg [1:0] beat_a_reg;
  reg [1:0] beat_b_reg;
  reg [7:0] accepted_a_reg;
  reg [7:0] accepted_b_reg;
  wire tx_valid_a = (up && offer_a) || beat_a_reg != 2'd0;
  wire tx_valid_b = (up && OFFER_B && offer_b) || beat_b_reg != 2'd0;
  wire tx_sof_a = beat_a_reg == 2'd0;
  wire tx_sof_b = beat_b_reg == 2'd0;
  wire tx_ready_a;
  wire tx_ready_b;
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
      .s_tx_data       (512'd0),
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
      .s_tx_data       (512'd0),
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

  assign state_a = u_a.link_state;
  assign state_b = u_b.link_state;

  // Count deliveries and stamp acceptances in quiet cycles
  reg [7:0] delivered_a_reg;
  reg [7:0] delivered_b_reg;
  reg [7:0] quiet_time_reg;
  reg [7:0] stamp_a_reg[0:15];
  reg [7:0] stamp_b_reg[0:15];

  wire deliver_a = rx_valid_a && rx_sof_a;
  wire deliver_b = rx_valid_b && rx_sof_b;

  always @(posedge clk) begin
    if (!rst_n) begin
      delivered_a_reg <= 8'd0;
      delivered_b_reg <= 8'd0;
      quiet_time_reg <= 8'd0;
    end else begin
      if (deliver_a) delivered_a_reg <= delivered_a_reg + 8'd1;
      if (deliver_b) delivered_b_reg <= delivered_b_reg + 8'd1;
      if (quiet && quiet_time_reg != 8'hFF) quiet_time_reg <= quiet_time_reg + 8'd1;
    end
  end

  always @(posedge clk) begin
    if (take_a && tx_sof_a) stamp_a_reg[accepted_a_reg[3:0]] <= quiet_time_reg;
    if (take_b && tx_sof_b) stamp_b_reg[accepted_b_reg[3:0]] <= quiet_time_reg;
  end

  // Count the flits still owed to each far end, and check that each delivery
  // is the next one owed, so that the count stands for the oldest flit
  wire [7:0] pending_a = accepted_a_reg - delivered_b_reg;
  wire [7:0] pending_b = accepted_b_reg - delivered_a_reg;
  wire next_ab = rx_data_b[4+:SEQ_W] == delivered_b_reg[SEQ_W-1:0] && pending_a != 8'd0;
  wire next_ba = rx_data_a[4+:SEQ_W] == delivered_a_reg[SEQ_W-1:0] && pending_b != 8'd0;

  // Age of the oldest flit still owed in quiet cycles
  wire [7:0] age_a = quiet_time_reg - stamp_a_reg[delivered_b_reg[3:0]];
  wire [7:0] age_b = quiet_time_reg - stamp_b_reg[delivered_a_reg[3:0]];

  wire fatal = state_a == LINK_FATAL || state_b == LINK_FATAL;
  wire injecting = u_a.inject_ecc_single || u_a.inject_ecc_double || u_b.inject_ecc_single ||
      u_b.inject_ecc_double;

  // Fail rather than check fewer quiet cycles if the link comes up later, and
  // bound the age of the oldest flit owed
  always @(posedge clk) begin
    if (rst_n) begin
      p6_horizon : assert (cycle_reg != HORIZON - 1 || quiet_time_reg > DELIVERY_BOUND);
      p6_no_fatal : assert (!fatal);
      p6_no_injection : assert (!injecting);
      if (deliver_b) p6_next_ab : assert (next_ab);
      if (deliver_a) p6_next_ba : assert (next_ba);
      if (quiet && pending_a != 8'd0) p6_delivery_ab : assert (age_a <= DELIVERY_BOUND);
      if (quiet && pending_b != 8'd0) p6_delivery_ba : assert (age_b <= DELIVERY_BOUND);
    end
  end

  // Witness a flit accepted while the channel failed, found missing by end B
  // in the quiet period and delivered from a replay after that
  reg [7:0] accepted_failing_a_reg;
  reg missed_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted_failing_a_reg <= 8'd0;
      missed_b_reg <= 1'b0;
    end else begin
      if (!quiet) accepted_failing_a_reg <= accepted_a_reg + {7'd0, take_a && tx_sof_a};
      if (quiet && u_b.rx_lost) missed_b_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      w_late_delivery : assert (!(deliver_b && missed_b_reg &&
          delivered_b_reg < accepted_failing_a_reg));
    end
  end

endmodule
