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
    parameter TAGGED = 1,
    parameter [31:0] RETRY_TIMEOUT = 32'd16,
    parameter [31:0] INIT_TIMEOUT = 32'd48,
    parameter [15:0] HOLDOFF_RESET = 16'd0,
    // Turn the channel quiet right after the first dropped or corrupted
    // flit, with no PHY stall before it
    parameter SINGLE_FAULT = 0,
    // From this cycle on until an end asks for a retrain or the solver turns
    // the channel quiet, corrupt every flit from A to B and drop every flit
    // from B to A, with no other fault (0 means no burst)
    parameter BURST = 0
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
  localparam [2:0] LINK_RETRAIN = 3'd3;
  localparam [2:0] LINK_FATAL = 3'd4;
  localparam [2:0] SRC_REPLAY = 3'd3;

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
  wire [7:0] delivered_b;
  wire fault_hit;
  wire retrain;

  wire ended = FAULT_CYCLES != 0 && cycle_reg >= FAULT_CYCLES;
  wire quiet = rst_n && (quiet_reg || quiet_now || ended);
  wire failing = !quiet && delivered_b >= FAULTS_FROM && BURST == 0;
  wire burst = BURST != 0 && cycle_reg >= BURST && !quiet;

  always @(posedge clk) begin
    if (!rst_n) quiet_reg <= 1'b0;
    else quiet_reg <= quiet || (SINGLE_FAULT != 0 && fault_hit) || (BURST != 0 && retrain);
  end

  wire retrain_req_a;
  wire retrain_req_b;
  wire stalls = failing && SINGLE_FAULT == 0;
  wire ready_a = !(stalls && stall_a);
  wire ready_b = !(stalls && stall_b);
  reg retrain_a_reg;
  reg retrain_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      retrain_a_reg <= 1'b0;
      retrain_b_reg <= 1'b0;
    end else begin
      retrain_a_reg <= retrain_req_a;
      retrain_b_reg <= retrain_req_b;
    end
  end

  // Answer a retrain request in any cycle while failing, at once when quiet
  wire done_a = retrain_req_a && (!failing || retrain_done_a);
  wire done_b = retrain_req_b && (!failing || retrain_done_b);

  // Offer tagged flits from both packers, numbered in acceptance order
  wire tx_sof_a;
  wire tx_sof_b;
  wire [7:0] accepted_a;
  wire [7:0] accepted_b;
  wire [7:0] tag_a = TAGGED && tx_sof_a ? accepted_a : 8'd0;
  wire [7:0] tag_b = TAGGED && tx_sof_b ? accepted_b : 8'd0;
  wire [511:0] tx_data_a = {472'd0, tag_a, 32'd0};
  wire [511:0] tx_data_b = {472'd0, tag_b, 32'd0};

  // Link ends and channels
  wire [511:0] rx_data_a;
  wire [511:0] rx_data_b;
  wire deliver_a;
  wire deliver_b;
  wire [7:0] delivered_a;

  tlr_fv_two_end #(
      .SEQ_W        (SEQ_W),
      .WINDOW       (WINDOW),
      .RETRY_TIMEOUT(RETRY_TIMEOUT),
      .INIT_TIMEOUT (INIT_TIMEOUT),
      .HOLDOFF_RESET(HOLDOFF_RESET)
  ) u_ends (
      .clk           (clk),
      .rst_n         (rst_n),
      .offer_a       (offer_a),
      .offer_b       (offer_b),
      .tx_data_a     (tx_data_a),
      .tx_data_b     (tx_data_b),
      .tx_sof_a      (tx_sof_a),
      .tx_sof_b      (tx_sof_b),
      .accept_a      (),
      .accept_b      (),
      .accepted_a    (accepted_a),
      .accepted_b    (accepted_b),
      .ready_a       (ready_a),
      .ready_b       (ready_b),
      .drop_ab       (failing && drop_ab),
      .drop_ba       (failing && drop_ba || burst),
      .corrupt_ab    (failing && corrupt_ab || burst),
      .corrupt_ba    (failing && corrupt_ba),
      .retrain_done_a(done_a),
      .retrain_done_b(done_b),
      .retrain_req_a (retrain_req_a),
      .retrain_req_b (retrain_req_b),
      .rx_data_a     (rx_data_a),
      .rx_data_b     (rx_data_b),
      .deliver_a     (deliver_a),
      .deliver_b     (deliver_b),
      .delivered_a   (delivered_a),
      .delivered_b   (delivered_b)
  );

  wire [2:0] state_a = u_ends.u_a.link_state;
  wire [2:0] state_b = u_ends.u_b.link_state;
  wire fatal = state_a == LINK_FATAL || state_b == LINK_FATAL;
  assign retrain = retrain_req_a || retrain_req_b;
  wire injecting = u_ends.u_a.inject_ecc_single || u_ends.u_a.inject_ecc_double ||
      u_ends.u_b.inject_ecc_single || u_ends.u_b.inject_ecc_double;

  // Check each delivery for its tag, type and number
  wire [7:0] pending_a = accepted_a - delivered_b;
  wire [7:0] pending_b = accepted_b - delivered_a;
  wire order_ab = rx_data_b[39:32] == delivered_b && rx_data_b[3:0] == TYPE_PROTOCOL &&
      rx_data_b[4+:SEQ_W] == delivered_b[SEQ_W-1:0] && pending_a != 8'd0;
  wire order_ba = rx_data_a[39:32] == delivered_a && rx_data_a[3:0] == TYPE_PROTOCOL &&
      rx_data_a[4+:SEQ_W] == delivered_a[SEQ_W-1:0] && pending_b != 8'd0;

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

  // Find the first flit that the channel drops or corrupts
  wire start_a = u_ends.phy_tx_valid_a && ready_a && u_ends.phy_tx_sof_a;
  wire start_b = u_ends.phy_tx_valid_b && ready_b && u_ends.phy_tx_sof_b;
  assign fault_hit = failing && (start_a && (drop_ab || corrupt_ab) || start_b && (drop_ba || corrupt_ba));

  // Leave retrain within a cycle of the request's fall
  reg stale_retrain_a_reg;
  reg stale_retrain_b_reg;

  always @(posedge clk) begin
    stale_retrain_a_reg <= rst_n && state_a == LINK_RETRAIN && !retrain_req_a;
    stale_retrain_b_reg <= rst_n && state_b == LINK_RETRAIN && !retrain_req_b;
    if (rst_n) begin
      p7_retrain_held_a : assert (!(stale_retrain_a_reg && state_a == LINK_RETRAIN));
      p7_retrain_held_b : assert (!(stale_retrain_b_reg && state_b == LINK_RETRAIN));
    end
  end

  // Recover from one lost flit without a retrain
  always @(posedge clk) begin
    if (rst_n && SINGLE_FAULT != 0) p7_single_no_retrain : assert (!retrain && !fatal);
  end

  // Retrain each end at most once after a burst
  reg [1:0] retrains_a_reg;
  reg [1:0] retrains_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      retrains_a_reg <= 2'd0;
      retrains_b_reg <= 2'd0;
    end else begin
      if (retrain_req_a && !retrain_a_reg && retrains_a_reg != 2'd3) retrains_a_reg <= retrains_a_reg + 2'd1;
      if (retrain_req_b && !retrain_b_reg && retrains_b_reg != 2'd3) retrains_b_reg <= retrains_b_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && BURST != 0)
      p7_burst_one_retrain : assert (!fatal && retrains_a_reg < 2'd2 && retrains_b_reg < 2'd2);
  end

  // Witness a flit that waits in the quiet period from before the end of a
  // retrain until it is delivered with both ends active again
  reg [7:0] since_retrain_reg;

  wire retrain_end = retrain_a_reg && !retrain_req_a || retrain_b_reg && !retrain_req_b;

  always @(posedge clk) begin
    if (!rst_n) since_retrain_reg <= 8'd0;
    else if (retrain_end) since_retrain_reg <= 8'd1;
    else if (since_retrain_reg != 8'd0 && since_retrain_reg != 8'hFF)
      since_retrain_reg <= since_retrain_reg + 8'd1;
  end

  wire retrained = since_retrain_reg != 8'd0 && state_a == LINK_ACTIVE && state_b == LINK_ACTIVE;
  wire late_ab = deliver_b && wait_ab_reg > since_retrain_reg;
  wire late_ba = deliver_a && wait_ba_reg > since_retrain_reg;

  always @(posedge clk) begin
    if (rst_n && !fatal) w_p7_retrain : assert (!(retrained && (late_ab || late_ba)));
  end

  // Witness a delivery after the numbers wrap, and a replay after the wrap
  // that answers a request and ends in a delivery
  reg asked_after_wrap_reg;
  reg replay_after_wrap_reg;

  wire asked_a = u_ends.u_a.rx_retry_req && state_a == LINK_ACTIVE;
  wire replay_a = u_ends.u_a.tx_boundary && u_ends.u_a.tx_sel == SRC_REPLAY;

  always @(posedge clk) begin
    if (!rst_n) begin
      asked_after_wrap_reg  <= 1'b0;
      replay_after_wrap_reg <= 1'b0;
    end else begin
      if (asked_a && delivered_b >= 8'd16 && pending_a != 8'd0) asked_after_wrap_reg <= 1'b1;
      if (asked_after_wrap_reg && replay_a) replay_after_wrap_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !fatal) begin
      w_wrap_delivery : assert (!(deliver_b && delivered_b == 8'd16));
      w_wrap_retry : assert (!(deliver_b && replay_after_wrap_reg));
    end
  end

endmodule
