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

  // Offer tagged flits, numbered in acceptance order
  wire tx_sof_a;
  wire tx_sof_b;
  wire accept_a;
  wire accept_b;
  wire [7:0] accepted_a;
  wire [7:0] accepted_b;
  wire [511:0] tx_data_a = {472'd0, tx_sof_a ? accepted_a : 8'd0, 32'd0};
  wire [511:0] tx_data_b = {472'd0, tx_sof_b ? accepted_b : 8'd0, 32'd0};

  // Link ends and channels
  wire [511:0] rx_data_a;
  wire [511:0] rx_data_b;
  wire deliver_a;
  wire deliver_b;
  wire [7:0] delivered_a;
  wire [7:0] delivered_b;

  tlr_fv_two_end #(
      .SEQ_W        (SEQ_W),
      .WINDOW       (WINDOW),
      .HOLDOFF_RESET(16'd0)
  ) u_ends (
      .clk           (clk),
      .rst_n         (rst_n),
      .offer_a       (offer_a),
      .offer_b       (offer_b),
      .tx_data_a     (tx_data_a),
      .tx_data_b     (tx_data_b),
      .tx_sof_a      (tx_sof_a),
      .tx_sof_b      (tx_sof_b),
      .accept_a      (accept_a),
      .accept_b      (accept_b),
      .accepted_a    (accepted_a),
      .accepted_b    (accepted_b),
      .ready_a       (ready_a),
      .ready_b       (ready_b),
      .drop_ab       (drop_ab),
      .drop_ba       (drop_ba),
      .corrupt_ab    (corrupt_ab),
      .corrupt_ba    (corrupt_ba),
      .retrain_done_a(retrain_done_a),
      .retrain_done_b(retrain_done_b),
      .retrain_req_a (retrain_req_a),
      .retrain_req_b (retrain_req_b),
      .rx_data_a     (rx_data_a),
      .rx_data_b     (rx_data_b),
      .deliver_a     (deliver_a),
      .deliver_b     (deliver_b),
      .delivered_a   (delivered_a),
      .delivered_b   (delivered_b)
  );

  // Note a fatal end, the one exception to delivery
  wire [2:0] state_a = u_ends.u_a.link_state;
  wire [2:0] state_b = u_ends.u_b.link_state;
  reg fatal_reg;

  always @(posedge clk) begin
    if (!rst_n) fatal_reg <= 1'b0;
    else if (state_a == LINK_FATAL || state_b == LINK_FATAL) fatal_reg <= 1'b1;
  end

  wire fatal = fatal_reg || state_a == LINK_FATAL || state_b == LINK_FATAL;

  // Stamp acceptances in quiet cycles
  reg [7:0] quiet_time_reg;
  reg [7:0] stamp_a_reg[0:15];
  reg [7:0] stamp_b_reg[0:15];

  always @(posedge clk) begin
    if (!rst_n) quiet_time_reg <= 8'd0;
    else if (quiet && quiet_time_reg != 8'hFF) quiet_time_reg <= quiet_time_reg + 8'd1;
  end

  always @(posedge clk) begin
    if (accept_a) stamp_a_reg[accepted_a[3:0]] <= quiet_time_reg;
    if (accept_b) stamp_b_reg[accepted_b[3:0]] <= quiet_time_reg;
  end

  // Deliver each accepted flit once, in order, with its own tag and number
  wire [7:0] pending_a = accepted_a - delivered_b;
  wire [7:0] pending_b = accepted_b - delivered_a;
  wire order_ab = rx_data_b[39:32] == delivered_b && rx_data_b[3:0] == TYPE_PROTOCOL &&
      rx_data_b[4+:SEQ_W] == delivered_b[SEQ_W-1:0] && pending_a != 8'd0;
  wire order_ba = rx_data_a[39:32] == delivered_a && rx_data_a[3:0] == TYPE_PROTOCOL &&
      rx_data_a[4+:SEQ_W] == delivered_a[SEQ_W-1:0] && pending_b != 8'd0;

  // Free a buffer entry only after the far end delivered it
  wire [SEQ_W-1:0] unacked_a = u_ends.u_a.wr_ptr - u_ends.u_a.ack_ptr;
  wire [SEQ_W-1:0] unacked_b = u_ends.u_b.wr_ptr - u_ends.u_b.ack_ptr;
  wire [SEQ_W-1:0] undelivered_a = u_ends.u_a.wr_ptr - delivered_b[SEQ_W-1:0];
  wire [SEQ_W-1:0] undelivered_b = u_ends.u_b.wr_ptr - delivered_a[SEQ_W-1:0];

  // Age of the oldest flit still owed in quiet cycles
  wire [7:0] age_a = quiet_time_reg - stamp_a_reg[delivered_b[3:0]];
  wire [7:0] age_b = quiet_time_reg - stamp_b_reg[delivered_a[3:0]];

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
    else if (u_ends.u_b.u_lrsm.crc_corrected) recovered_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && !fatal) begin
      w_delivery_both_ways : assert (!(deliver_b && delivered_a != 8'd0));
      w_delivery_after_retry : assert (!(deliver_b && recovered_reg));
    end
  end

endmodule
