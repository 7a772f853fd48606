// Marked flit across a lossy pair

module tlr_fv_mark (
    input wire clk,

    // Packers and mark choice
    input wire offer_a,
    input wire offer_b,
    input wire mark_now,

    // Channel faults and PHY
    input wire drop_ab,
    input wire drop_ba,
    input wire corrupt_ab,
    input wire corrupt_ba,
    input wire ready_a,
    input wire ready_b,
    input wire retrain_done_a,
    input wire retrain_done_b
);

  localparam SEQ_W = 4;
  localparam WINDOW = 4;
  localparam MARK_BIT = 32;
  localparam OWED_W = 4;
  localparam [OWED_W-1:0] OWED_MAX = 4'd8;
  localparam [2:0] LINK_FATAL = 3'd4;
  localparam [11:0] REG_RETRY_TIMEOUT = 12'h008;
  localparam [11:0] REG_INIT_TIMEOUT = 12'h00C;
  localparam [31:0] RETRY_TIMEOUT = 32'd16;
  localparam [31:0] INIT_TIMEOUT = 32'd48;

  // Reset in the first cycle only
  reg rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // Answer a retrain only while it is requested
  wire retrain_req_a;
  wire retrain_req_b;
  wire done_a = retrain_req_a && retrain_done_a;
  wire done_b = retrain_req_b && retrain_done_b;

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

  // Offer flits, with the mark in byte 4 of the first beat of one of A's
  reg [1:0] beat_a_reg;
  reg [1:0] beat_b_reg;
  reg marked_reg;
  wire tx_valid_a = offer_a || beat_a_reg != 2'd0;
  wire tx_valid_b = offer_b || beat_b_reg != 2'd0;
  wire tx_sof_a = beat_a_reg == 2'd0;
  wire tx_sof_b = beat_b_reg == 2'd0;
  wire tx_ready_a;
  wire tx_ready_b;
  wire take_a = tx_valid_a && tx_ready_a;
  wire take_b = tx_valid_b && tx_ready_b;
  wire accept_a = take_a && tx_sof_a;
  wire mark_bit = tx_sof_a && mark_now && !marked_reg;
  wire mark_take = accept_a && mark_bit;
  wire [511:0] tx_data_a = {{(511 - MARK_BIT) {1'b0}}, mark_bit, {MARK_BIT{1'b0}}};

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_a_reg <= 2'd0;
      beat_b_reg <= 2'd0;
    end else begin
      if (take_a) beat_a_reg <= beat_a_reg + 2'd1;
      if (take_b) beat_b_reg <= beat_b_reg + 2'd1;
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
      .drop     (drop_ab),
      .corrupt  (corrupt_ab),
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
      .drop     (drop_ba),
      .corrupt  (corrupt_ba),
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

  // Note a fatal end, the one exception to delivery
  reg fatal_reg;
  wire fatal_now = u_a.link_state == LINK_FATAL || u_b.link_state == LINK_FATAL;
  wire fatal = fatal_reg || fatal_now;

  always @(posedge clk) begin
    if (!rst_n) fatal_reg <= 1'b0;
    else if (fatal_now) fatal_reg <= 1'b1;
  end

  // Track the flits owed to B and the place of the mark among them
  reg [OWED_W-1:0] owed_reg;
  reg [OWED_W-1:0] ahead_reg;
  reg mark_done_reg;

  wire deliver_b = rx_valid_b && rx_sof_b;
  wire deliver_mark = deliver_b && rx_data_b[MARK_BIT];
  wire [OWED_W-1:0] owed_next = owed_reg + {{(OWED_W - 1) {1'b0}}, accept_a} -
      {{(OWED_W - 1) {1'b0}}, deliver_b};

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= {OWED_W{1'b0}};
      ahead_reg <= {OWED_W{1'b0}};
      marked_reg <= 1'b0;
      mark_done_reg <= 1'b0;
    end else begin
      owed_reg <= owed_next;
      if (mark_take) begin
        marked_reg <= 1'b1;
        ahead_reg  <= owed_reg - {{(OWED_W - 1) {1'b0}}, deliver_b};
      end else if (deliver_b && ahead_reg != {OWED_W{1'b0}}) begin
        ahead_reg <= ahead_reg - {{(OWED_W - 1) {1'b0}}, 1'b1};
      end
      if (deliver_mark) mark_done_reg <= 1'b1;
    end
  end

  // Deliver the mark once, after the flits ahead of it and before the rest
  wire mark_due = marked_reg && !mark_done_reg && ahead_reg == {OWED_W{1'b0}};

  always @(posedge clk) begin
    if (rst_n && !fatal) begin
      if (deliver_b) p1_owed : assert (owed_reg != {OWED_W{1'b0}});
      if (deliver_b && mark_due) p1_mark_in_turn : assert (deliver_mark);
      if (deliver_mark) p1_mark_once : assert (mark_due);
      p1_owed_bound : assert (owed_reg <= OWED_MAX);
    end
  end

endmodule
