// Two link ends over a lossy channel

module tlr_fv_pair (
    input wire clk,
    input wire rst_n,

    // Packers
    input wire offer_a,
    input wire offer_b,

    // Channel faults and PHY
    input wire drop_ab,
    input wire drop_ba,
    input wire corrupt_ab,
    input wire corrupt_ba,
    input wire ready_a,
    input wire ready_b,
    input wire retrain_done_a,
    input wire retrain_done_b,
    input wire quiet
);

  localparam SEQ_W = 4;
  localparam WINDOW = 4;
  localparam DELIVERY_BOUND = 48;
  localparam [3:0] TYPE_PROTOCOL = 4'h1;
  localparam [2:0] LINK_FATAL = 3'd4;
  localparam [11:0] REG_RETRY_TIMEOUT = 12'h008;
  localparam [11:0] REG_INIT_TIMEOUT = 12'h00C;
  localparam [31:0] RETRY_TIMEOUT = 32'd16;
  localparam [31:0] INIT_TIMEOUT = 32'd48;

  // Reset once, then keep the link up
  reg started = 1'b0;
  reg quiet_reg = 1'b0;

  always @(posedge clk) begin
    started   <= 1'b1;
    quiet_reg <= quiet;
  end

  always @(*) begin
    assume (rst_n == started);
    if (quiet_reg) assume (quiet);
  end

  // Stop faults and stalls once the channel is quiet
  wire retrain_req_a;
  wire retrain_req_b;

  always @(*) begin
    if (quiet) begin
      assume (!drop_ab && !drop_ba && !corrupt_ab && !corrupt_ba);
      assume (ready_a && ready_b);
      assume (retrain_done_a == retrain_req_a && retrain_done_b == retrain_req_b);
    end else begin
      assume (!retrain_done_a || retrain_req_a);
      assume (!retrain_done_b || retrain_req_b);
    end
  end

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

  // Offer tagged flits, numbered in acceptance order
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
  wire [511:0] tx_data_a = {472'd0, tx_sof_a ? accepted_a_reg : 8'd0, 32'd0};
  wire [511:0] tx_data_b = {472'd0, tx_sof_b ? accepted_b_reg : 8'd0, 32'd0};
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
      .phy_retrain_done(retrain_done_a),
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
      .phy_retrain_done(retrain_done_b),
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

  always @(posedge clk) begin
    if (!rst_n) fatal_reg <= 1'b0;
    else if (u_a.link_state == LINK_FATAL || u_b.link_state == LINK_FATAL) fatal_reg <= 1'b1;
  end

  wire fatal = fatal_reg || u_a.link_state == LINK_FATAL || u_b.link_state == LINK_FATAL;

  // Count deliveries and stamp acceptances in quiet cycles
  reg [7:0] delivered_a_reg;
  reg [7:0] delivered_b_reg;
  reg [7:0] quiet_time_reg;
  reg [7:0] stamp_a_reg[0:15];
  reg [7:0] stamp_b_reg[0:15];

  wire deliver_b = rx_valid_b && rx_sof_b;
  wire deliver_a = rx_valid_a && rx_sof_a;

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

  // Deliver each accepted flit once, in order, with its own tag and number
  wire [7:0] pending_a = accepted_a_reg - delivered_b_reg;
  wire [7:0] pending_b = accepted_b_reg - delivered_a_reg;
  wire order_ab = rx_data_b[39:32] == delivered_b_reg && rx_data_b[3:0] == TYPE_PROTOCOL &&
      rx_data_b[4+:SEQ_W] == delivered_b_reg[SEQ_W-1:0] && pending_a != 8'd0;
  wire order_ba = rx_data_a[39:32] == delivered_a_reg && rx_data_a[3:0] == TYPE_PROTOCOL &&
      rx_data_a[4+:SEQ_W] == delivered_a_reg[SEQ_W-1:0] && pending_b != 8'd0;

  // Free a buffer entry only after the far end delivered it
  wire [SEQ_W-1:0] unacked_a = u_a.wr_ptr - u_a.ack_ptr;
  wire [SEQ_W-1:0] unacked_b = u_b.wr_ptr - u_b.ack_ptr;
  wire [SEQ_W-1:0] undelivered_a = u_a.wr_ptr - delivered_b_reg[SEQ_W-1:0];
  wire [SEQ_W-1:0] undelivered_b = u_b.wr_ptr - delivered_a_reg[SEQ_W-1:0];

  // Age of the oldest flit still owed in quiet cycles
  wire [7:0] age_a = quiet_time_reg - stamp_a_reg[delivered_b_reg[3:0]];
  wire [7:0] age_b = quiet_time_reg - stamp_b_reg[delivered_a_reg[3:0]];

  always @(posedge clk) begin
    if (rst_n && !fatal) begin
      if (deliver_b) p1_order_ab : assert (order_ab);
      if (deliver_a) p1_order_ba : assert (order_ba);
      p3_acked_delivered_a : assert (undelivered_a <= unacked_a);
      p3_acked_delivered_b : assert (undelivered_b <= unacked_b);
      if (quiet && pending_a != 8'd0) p6_delivery_ab : assert (age_a <= DELIVERY_BOUND);
      if (quiet && pending_b != 8'd0) p6_delivery_ba : assert (age_b <= DELIVERY_BOUND);
    end
  end

  // Witness a delivery at each end, and one after a retry that succeeded,
  // which the reach tasks must find
  reg recovered_reg;

  always @(posedge clk) begin
    if (!rst_n) recovered_reg <= 1'b0;
    else if (u_b.u_lrsm.crc_corrected) recovered_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && !fatal) begin
      w_delivery_both_ways : assert (!(deliver_b && delivered_a_reg != 8'd0));
      w_delivery_after_retry : assert (!(deliver_b && recovered_reg));
    end
  end

endmodule
