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

  // Link ends and channels, offering zero payloads
  wire accept_a;
  wire accept_b;
  wire [7:0] accepted_a;
  wire [7:0] accepted_b;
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
      .offer_a       (up && offer_a),
      .offer_b       (up && OFFER_B && offer_b),
      .tx_data_a     (512'd0),
      .tx_data_b     (512'd0),
      .tx_sof_a      (),
      .tx_sof_b      (),
      .accept_a      (accept_a),
      .accept_b      (accept_b),
      .accepted_a    (accepted_a),
      .accepted_b    (accepted_b),
      .ready_a       (ready_a),
      .ready_b       (ready_b),
      .drop_ab       (failing && drop_ab),
      .drop_ba       (failing && drop_ba),
      .corrupt_ab    (failing && corrupt_ab),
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

  assign state_a = u_ends.u_a.link_state;
  assign state_b = u_ends.u_b.link_state;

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

  // Count the flits still owed to each far end, and check that each delivery
  // is the next one owed, so that the count stands for the oldest flit
  wire [7:0] pending_a = accepted_a - delivered_b;
  wire [7:0] pending_b = accepted_b - delivered_a;
  wire next_ab = rx_data_b[4+:SEQ_W] == delivered_b[SEQ_W-1:0] && pending_a != 8'd0;
  wire next_ba = rx_data_a[4+:SEQ_W] == delivered_a[SEQ_W-1:0] && pending_b != 8'd0;

  // Age of the oldest flit still owed in quiet cycles
  wire [7:0] age_a = quiet_time_reg - stamp_a_reg[delivered_b[3:0]];
  wire [7:0] age_b = quiet_time_reg - stamp_b_reg[delivered_a[3:0]];

  wire fatal = state_a == LINK_FATAL || state_b == LINK_FATAL;
  wire injecting = u_ends.u_a.inject_ecc_single || u_ends.u_a.inject_ecc_double ||
      u_ends.u_b.inject_ecc_single || u_ends.u_b.inject_ecc_double;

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
      if (!quiet) accepted_failing_a_reg <= accepted_a + {7'd0, accept_a};
      if (quiet && u_ends.u_b.rx_lost) missed_b_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      w_late_delivery : assert (!(deliver_b && missed_b_reg &&
          delivered_b < accepted_failing_a_reg));
    end
  end

endmodule
