// Marked flit across a lossy pair

// Connect the header stamp checker of one direction, from the asking end's
// transmitter to the answering end's receiver
`define TLR_FV_STAMP_PATHS(NAME, ASK, ANSWER, HELD) \
  tlr_fv_mark_stamp NAME ( \
      .clk          (clk), \
      .check        (rst_n && !fatal), \
      .expected     (ASK.u_rx.expected_reg), \
      .acked        (ANSWER.u_rbuf.ack_ptr_reg), \
      .written      (ANSWER.u_rbuf.wr_ptr_reg), \
      .head_valid   (ASK.u_tx.head_valid_reg), \
      .head_src     (ASK.u_tx.head_src_reg), \
      .head_beat    (ASK.u_tx.head_beat_reg), \
      .head_data    (ASK.u_tx.head_data_reg[15:0]), \
      .out_valid    (ASK.u_tx.out_valid_reg), \
      .out_sof      (ASK.u_tx.out_sof_reg), \
      .out_data     (ASK.u_tx.out_data_reg[15:0]), \
      .in_valid     (ANSWER.u_rx.in_valid_reg), \
      .in_sof       (ANSWER.u_rx.in_sof_reg), \
      .in_data      (ANSWER.u_rx.in_data_reg[15:0]), \
      .hdr_request  (ANSWER.u_rx.hdr_retry_req_reg), \
      .hdr_init     (ANSWER.u_rx.hdr_init_reg), \
      .hdr_beat     (ANSWER.u_rx.beat_reg), \
      .hdr_seq      (ANSWER.u_rx.hdr_seq_reg), \
      .hdr_ack      (ANSWER.u_rx.hdr_ack_reg), \
      .verdict      (ANSWER.u_rx.retry_req_reg), \
      .verdict_init (ANSWER.u_rx.init_reg), \
      .verdict_open (ANSWER.u_rx.noninit_reg), \
      .verdict_seq  (ANSWER.u_rx.seq_reg), \
      .verdict_ack  (ANSWER.u_rx.ack_seq_reg), \
      .target_held  (HELD), \
      .target       (ANSWER.u_rrsm.rewind_seq_reg), \
      .peer_held    (ANSWER.link_state == LINK_INIT && ANSWER.u_init.phase_reg || \
          ANSWER.link_activate), \
      .peer_seq     (ANSWER.u_init.peer_seq_reg), \
      .activate_held(ANSWER.u_rrsm.init_check_reg), \
      .activate_seq (ANSWER.u_rrsm.peer_seq_reg) \
  );

module tlr_fv_mark #(
    // Follow marked flits from A to B, from B to A, or both
    parameter MARK_AB = 1,
    parameter MARK_BA = 0,
    parameter [31:0] RETRY_TIMEOUT = 32'd16,
    parameter [31:0] INIT_TIMEOUT = 32'd48,
    parameter [15:0] HOLDOFF_RESET = 16'd0,
    // Check the control invariants of both ends
    parameter CONTROL = 0,
    // Start from any state, with no reset and a quiet channel, and check
    // that the oldest flit owed is delivered within RESPONSE_BOUND cycles
    parameter RESPONSE = 0,
    parameter RESPONSE_BOUND = 100,
    // Stall cycles that the PHYs may spend in the quiet period
    parameter STALL_BUDGET = 4,
    // Check one stage of the response instead, within STAGE_BOUND cycles
    parameter STAGE = 0,
    parameter STAGE_BOUND = 40,
    // Check that no retry opens once the channel has been quiet for
    // QUIET_AGE cycles, counted from the start or, with AGE_ACTIVE set, from
    // the last cycle in which an end was not active
    parameter QUIET_AGE = 0,
    parameter AGE_ACTIVE = 0
) (
    input wire clk,

    // Packers and mark choice
    input wire offer_a,
    input wire offer_b,
    input wire mark_now_a,
    input wire mark_now_b,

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

  localparam MARK_BIT = 32;
  localparam [2:0] LINK_INIT = 3'd1;
  localparam [2:0] LINK_ACTIVE = 3'd2;
  localparam [2:0] LINK_RETRAIN = 3'd3;
  localparam [2:0] LINK_FATAL = 3'd4;
  localparam [2:0] SRC_REPLAY = 3'd3;

  // Reset in the first cycle only, or never from a free start
  reg reset_done_reg = 1'b0;
  wire rst_n = RESPONSE != 0 || reset_done_reg;

  always @(posedge clk) reset_done_reg <= 1'b1;

  // Answer a retrain only while it is requested. From a free start the PHY
  // answers in the request's first or second cycle.
  wire retrain_req_a;
  wire retrain_req_b;
  reg retrain_held_a_reg = 1'b0;
  reg retrain_held_b_reg = 1'b0;
  wire done_a = retrain_req_a && (retrain_done_a || RESPONSE != 0 && retrain_held_a_reg);
  wire done_b = retrain_req_b && (retrain_done_b || RESPONSE != 0 && retrain_held_b_reg);

  always @(posedge clk) begin
    retrain_held_a_reg <= retrain_req_a && !done_a;
    retrain_held_b_reg <= retrain_req_b && !done_b;
  end

  // Keep the channel quiet from a free start, and spend at most
  // STALL_BUDGET stall cycles
  reg [7:0] stalls_reg = 8'd0;
  wire quiet = RESPONSE != 0;
  wire stall_spent = quiet && stalls_reg >= STALL_BUDGET;
  wire phy_ready_a = ready_a || stall_spent;
  wire phy_ready_b = ready_b || stall_spent;
  wire stall = !phy_ready_a || !phy_ready_b;

  always @(posedge clk) if (stall) stalls_reg <= stalls_reg + 8'd1;

  // Offer flits, with the mark in byte 4 of one flit's first beat
  wire mark_bit_a;
  wire mark_bit_b;
  wire [511:0] tx_data_a = {{(511 - MARK_BIT) {1'b0}}, mark_bit_a, {MARK_BIT{1'b0}}};
  wire [511:0] tx_data_b = {{(511 - MARK_BIT) {1'b0}}, mark_bit_b, {MARK_BIT{1'b0}}};

  // Link ends and channels
  tlr_fv_two_end #(
      .SEQ_W        (4),
      .WINDOW       (4),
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
      .tx_sof_a      (),
      .tx_sof_b      (),
      .accept_a      (),
      .accept_b      (),
      .accepted_a    (),
      .accepted_b    (),
      .ready_a       (phy_ready_a),
      .ready_b       (phy_ready_b),
      .drop_ab       (drop_ab && !quiet),
      .drop_ba       (drop_ba && !quiet),
      .corrupt_ab    (corrupt_ab && !quiet),
      .corrupt_ba    (corrupt_ba && !quiet),
      .retrain_done_a(done_a),
      .retrain_done_b(done_b),
      .retrain_req_a (retrain_req_a),
      .retrain_req_b (retrain_req_b),
      .rx_data_a     (),
      .rx_data_b     (),
      .deliver_a     (),
      .deliver_b     (),
      .delivered_a   (),
      .delivered_b   ()
  );

  // Note a fatal end, the one exception to delivery
  reg fatal_reg;
  wire fatal_now = u_ends.u_a.link_state == LINK_FATAL || u_ends.u_b.link_state == LINK_FATAL;
  wire fatal = fatal_reg || fatal_now;

  always @(posedge clk) begin
    if (!rst_n) fatal_reg <= 1'b0;
    else if (fatal_now) fatal_reg <= 1'b1;
  end

  // Follow the marked flits of each direction
  wire wrapped_a;

  generate
    if (MARK_AB != 0) begin : g_ab
      tlr_fv_mark_flow #(
          .DIR(0)
      ) u_flow (
          .clk     (clk),
          .rst_n   (rst_n),
          .fatal   (fatal),
          .mark_now(mark_now_a),
          .mark_bit(mark_bit_a),
          .wrapped (wrapped_a)
      );
    end else begin : g_ab_off
      assign mark_bit_a = 1'b0;
      assign wrapped_a = 1'b0;
    end

    if (MARK_BA != 0) begin : g_ba
      tlr_fv_mark_flow #(
          .DIR(1)
      ) u_flow (
          .clk     (clk),
          .rst_n   (rst_n),
          .fatal   (fatal),
          .mark_now(mark_now_b),
          .mark_bit(mark_bit_b),
          .wrapped ()
      );
    end else begin : g_ba_off
      assign mark_bit_b = 1'b0;
    end
  endgenerate

  // Check the state that both directions share
  always @(posedge clk) begin
    if (rst_n) begin
      i_fatal : assert (!fatal_reg || fatal_now);

      // Programmed registers
      i_apb : assert (u_ends.apb_step_reg <= 3'd4);
      if (u_ends.apb_step_reg == 3'd4) begin
        i_retry_timeout_a : assert (u_ends.u_a.u_csr.retry_timeout_reg == RETRY_TIMEOUT[15:0]);
        i_retry_timeout_b : assert (u_ends.u_b.u_csr.retry_timeout_reg == RETRY_TIMEOUT[15:0]);
        i_init_timeout_a : assert (u_ends.u_a.u_csr.init_timeout_reg == INIT_TIMEOUT[19:0]);
        i_init_timeout_b : assert (u_ends.u_b.u_csr.init_timeout_reg == INIT_TIMEOUT[19:0]);
      end
      i_quiet_csr : assert (!u_ends.u_a.link_reset && !u_ends.u_b.link_reset &&
          !u_ends.u_a.inject_crc && !u_ends.u_b.inject_crc &&
          !u_ends.u_a.inject_ecc_single && !u_ends.u_a.inject_ecc_double &&
          !u_ends.u_b.inject_ecc_single && !u_ends.u_b.inject_ecc_double);

      // Packer framing
      i_frame_a : assert (u_ends.u_a.u_tx.in_count_reg == u_ends.beat_a_reg);
      i_frame_b : assert (u_ends.u_b.u_tx.in_count_reg == u_ends.beat_b_reg);
    end
  end

  // Keep the skid payloads zero outside the mark, as the buffer model requires
  localparam [511:0] MARK_MASK = 512'd1 << MARK_BIT;
  localparam [511:0] KEEP_A = MARK_AB != 0 ? ~MARK_MASK : ~512'd0;
  localparam [511:0] KEEP_B = MARK_BA != 0 ? ~MARK_MASK : ~512'd0;

  always @(posedge clk) begin
    if (rst_n) begin
      i_skid_zero_a : assert ((u_ends.u_a.u_tx.skid_data_reg & KEEP_A) == 512'd0);
      i_skid_zero_b : assert ((u_ends.u_b.u_tx.skid_data_reg & KEEP_B) == 512'd0);
    end
  end

  // Keep both ends in step through the programming and the hold-off, and
  // bound the replay read pointers
  localparam [3:0] READ_LAG = 4'd5;
  localparam [3:0] TARGET_LAG = 4'd4;

  generate
    if (CONTROL != 0) begin : g_control
      always @(posedge clk) begin
        if (rst_n) begin
          if (u_ends.apb_step_reg < 3'd4)
            i_apb_holdoff : assert (u_ends.u_a.u_init.holdoff_count_reg +
                {13'd0, u_ends.apb_step_reg} == HOLDOFF_RESET);
          i_holdoff_pair : assert (u_ends.u_a.u_init.holdoff_count_reg ==
              u_ends.u_b.u_init.holdoff_count_reg &&
              u_ends.u_a.u_init.holdoff_reg == u_ends.u_b.u_init.holdoff_reg);
        end
      end

      // Keep each read pointer and each rewind target a few numbers behind
      // the write pointer, and let a read stop mid-flit only on a written
      // flit. A read that reached the write pointer halfway through a flit
      // would never finish it, and the transmit head would wait forever.
      wire [3:0] lag_a = u_ends.u_a.u_rbuf.wr_ptr_reg - u_ends.u_a.u_rbuf.rd_seq_reg;
      wire [3:0] lag_b = u_ends.u_b.u_rbuf.wr_ptr_reg - u_ends.u_b.u_rbuf.rd_seq_reg;
      wire [3:0] target_lag_a = u_ends.u_a.u_rbuf.wr_ptr_reg - u_ends.u_a.u_rrsm.rewind_seq_reg;
      wire [3:0] target_lag_b = u_ends.u_b.u_rbuf.wr_ptr_reg - u_ends.u_b.u_rrsm.rewind_seq_reg;
      wire held_a = u_ends.u_a.u_rrsm.rewind_pending_reg && !u_ends.u_a.u_rrsm.init_target_reg &&
          u_ends.u_a.link_state == LINK_ACTIVE && !u_ends.u_a.link_activate;
      wire held_b = u_ends.u_b.u_rrsm.rewind_pending_reg && !u_ends.u_b.u_rrsm.init_target_reg &&
          u_ends.u_b.link_state == LINK_ACTIVE && !u_ends.u_b.link_activate;

      // Find the rest of a replayed flit in the read pipeline or still to be
      // read, because the head waits for it with no timeout
      wire [1:0] head_beat_a = u_ends.u_a.u_tx.head_beat_reg;
      wire [1:0] head_beat_b = u_ends.u_b.u_tx.head_beat_reg;
      wire [2:0] piped_a = u_ends.u_a.u_rbuf.fifo_committed[2:0];
      wire [2:0] piped_b = u_ends.u_b.u_rbuf.fifo_committed[2:0];
      wire rest_a = u_ends.u_a.u_tx.head_valid_reg && u_ends.u_a.u_tx.head_src_reg == SRC_REPLAY &&
          head_beat_a != 2'd3;
      wire rest_b = u_ends.u_b.u_tx.head_valid_reg && u_ends.u_b.u_tx.head_src_reg == SRC_REPLAY &&
          head_beat_b != 2'd3;
      wire rest_held_a = piped_a >= 3'd3 - {1'b0, head_beat_a};
      wire rest_held_b = piped_b >= 3'd3 - {1'b0, head_beat_b};
      wire rest_read_a = lag_a != 4'd0 &&
          u_ends.u_a.u_rbuf.rd_beat_reg == head_beat_a + piped_a[1:0] + 2'd1;
      wire rest_read_b = lag_b != 4'd0 &&
          u_ends.u_b.u_rbuf.rd_beat_reg == head_beat_b + piped_b[1:0] + 2'd1;

      always @(posedge clk) begin
        if (rst_n && !fatal) begin
          i_read_lag_a : assert (lag_a <= READ_LAG);
          i_read_lag_b : assert (lag_b <= READ_LAG);
          if (held_a) i_target_lag_a : assert (target_lag_a <= TARGET_LAG);
          if (held_b) i_target_lag_b : assert (target_lag_b <= TARGET_LAG);
          if (u_ends.u_a.u_tx.skid_valid_reg && u_ends.u_a.u_tx.skid_first_reg)
            i_skid_lag_a : assert (lag_a <= TARGET_LAG);
          if (u_ends.u_b.u_tx.skid_valid_reg && u_ends.u_b.u_tx.skid_first_reg)
            i_skid_lag_b : assert (lag_b <= TARGET_LAG);
          if (lag_a == 4'd0) i_read_idle_a : assert (u_ends.u_a.u_rbuf.rd_beat_reg == 2'd0);
          if (lag_b == 4'd0) i_read_idle_b : assert (u_ends.u_b.u_rbuf.rd_beat_reg == 2'd0);
          if (rest_a) i_replay_rest_a : assert (rest_held_a || rest_read_a);
          if (rest_b) i_replay_rest_b : assert (rest_held_b || rest_read_b);
        end
      end

      // Keep the header stamps of each direction in order, and every retry
      // request, init number and waiting rewind target at or behind the
      // asking end's expected number
      `TLR_FV_STAMP_PATHS(u_stamp_ab, u_ends.u_b, u_ends.u_a, held_a)
      `TLR_FV_STAMP_PATHS(u_stamp_ba, u_ends.u_a, u_ends.u_b, held_b)
    end
  endgenerate

  // Time the oldest flit owed in each direction from a free start, counting
  // no stall cycle
  generate
    if (RESPONSE != 0) begin : g_response
      reg [7:0] wait_ab_reg = 8'd0;
      reg [7:0] wait_ba_reg = 8'd0;
      wire owed_ab = g_ab.u_flow.owed_reg != 4'd0;
      wire owed_ba = g_ba.u_flow.owed_reg != 4'd0;

      always @(posedge clk) begin
        if (u_ends.deliver_b || !owed_ab) wait_ab_reg <= 8'd0;
        else if (!stall && wait_ab_reg != 8'hFF) wait_ab_reg <= wait_ab_reg + 8'd1;
        if (u_ends.deliver_a || !owed_ba) wait_ba_reg <= 8'd0;
        else if (!stall && wait_ba_reg != 8'hFF) wait_ba_reg <= wait_ba_reg + 8'd1;
      end

      always @(posedge clk) begin
        if (!fatal) begin
          p7_response_ab : assert (wait_ab_reg < RESPONSE_BOUND);
          p7_response_ba : assert (wait_ba_reg < RESPONSE_BOUND);
        end
      end

      // Witness a start with an end in retrain and a flit owed, followed by
      // a delivery once both ends are active again
      reg first_reg = 1'b1;
      reg retrain_start_reg = 1'b0;
      reg active_again_reg = 1'b0;
      wire in_retrain_a = u_ends.u_a.link_state == LINK_RETRAIN;
      wire in_retrain_b = u_ends.u_b.link_state == LINK_RETRAIN;
      wire retrain_now = in_retrain_a || in_retrain_b;
      wire both_active = u_ends.u_a.link_state == LINK_ACTIVE &&
          u_ends.u_b.link_state == LINK_ACTIVE;

      always @(posedge clk) begin
        first_reg <= 1'b0;
        if (first_reg && retrain_now && owed_ab) retrain_start_reg <= 1'b1;
        if (retrain_start_reg && both_active) active_again_reg <= 1'b1;
      end

      always @(posedge clk) begin
        if (!fatal) w_retrain_start : assert (!(active_again_reg && u_ends.deliver_b));
      end

      // Order each retry machine's state by its retrain count, then its try
      // count. Only a success lowers it, so it can rise at most 14 times
      // between two successes before the end turns fatal.
      wire [4:0] count_a = {u_ends.u_a.u_lrsm.retrains_reg, u_ends.u_a.u_lrsm.tries_reg};
      wire [4:0] count_b = {u_ends.u_b.u_lrsm.retrains_reg, u_ends.u_b.u_lrsm.tries_reg};
      reg [4:0] count_a_reg = 5'd0;
      reg [4:0] count_b_reg = 5'd0;

      always @(posedge clk) begin
        count_a_reg <= count_a;
        count_b_reg <= count_b;
      end

      // Note a rise of either count since the last cycle
      wire rise_a = !first_reg && count_a > count_a_reg;
      wire rise_b = !first_reg && count_b > count_b_reg;

      // Note an end entering retrain, which follows one escalation each, or
      // a request that stood at the start
      reg retrain_a_reg = 1'b0;
      reg retrain_b_reg = 1'b0;
      wire retrain_entry = !first_reg && (in_retrain_a && !retrain_a_reg ||
          in_retrain_b && !retrain_b_reg);

      always @(posedge clk) begin
        retrain_a_reg <= in_retrain_a;
        retrain_b_reg <= in_retrain_b;
      end

      // End each stage. A stall cycle ends a stage as well, because the
      // quiet period holds at most STALL_BUDGET of them.
      wire settled = fatal || u_ends.deliver_b || !owed_ab;
      wire escalated = rise_a || rise_b || retrain_entry || stall;
      reg stage_exit;

      always @(*) begin
        case (STAGE)
          1: stage_exit = settled || escalated || both_active;
          2: stage_exit = settled || escalated || !both_active;
          default: stage_exit = 1'b1;
        endcase
      end

      // Start stage 2 with both ends active and a flit owed to B
      always @(*) begin
        if (STAGE == 2 && first_reg) assume (both_active && owed_ab);
      end

      // Count the cycles before the stage ends
      reg stage_done_reg = 1'b0;
      reg [7:0] stage_wait_reg = 8'd0;
      reg stage_active_end_reg = 1'b0;

      always @(posedge clk) begin
        if (stage_exit && !stage_done_reg) begin
          stage_done_reg <= 1'b1;
          stage_active_end_reg <= !settled && !escalated && both_active;
        end
        if (!stage_done_reg && !stage_exit && stage_wait_reg != 8'hFF)
          stage_wait_reg <= stage_wait_reg + 8'd1;
      end

      always @(posedge clk) begin
        if (STAGE != 0)
          s_stage : assert (stage_done_reg || stage_exit || stage_wait_reg < STAGE_BOUND);
      end

      // Witness each stage from its hardest start: stage 1 from an end in
      // retrain, ending with both ends active, and stage 2 from B's last try
      // before it turns fatal, with no delivery under way, ending with the
      // flit delivered
      reg hard_start_reg = 1'b0;
      wire last_try_b = u_ends.u_b.u_lrsm.open_reg && count_b == {2'd2, 3'd4} &&
          !u_ends.u_b.u_rx.deliver_reg && !u_ends.u_b.u_rx.out_busy_reg &&
          !u_ends.u_b.u_rx.out_valid_reg;
      wire hard_start = STAGE == 1 ? retrain_now && owed_ab : last_try_b;

      always @(posedge clk) begin
        if (first_reg && hard_start) hard_start_reg <= 1'b1;
      end

      always @(posedge clk) begin
        if (!fatal) begin
          w_stage_active : assert (!(hard_start_reg && stage_active_end_reg));
          w_stage_delivered : assert (!(hard_start_reg && !stage_done_reg && u_ends.deliver_b &&
              stage_wait_reg >= RETRY_TIMEOUT[7:0]));
        end
      end

      // Age the quiet period, saturating at QUIET_AGE
      reg [7:0] quiet_age_reg = 8'd0;
      wire age_restart = AGE_ACTIVE != 0 && !both_active;

      always @(posedge clk) begin
        if (age_restart) quiet_age_reg <= 8'd0;
        else if (quiet_age_reg < QUIET_AGE) quiet_age_reg <= quiet_age_reg + 8'd1;
      end

      // Open no retry on a receive verdict once the age is reached. An init
      // timeout that opens a retry also escalates, so the chain counts it.
      wire opening_a = u_ends.u_a.u_lrsm.open_now && !u_ends.u_a.u_lrsm.init_failed;
      wire opening_b = u_ends.u_b.u_lrsm.open_now && !u_ends.u_b.u_lrsm.init_failed;

      always @(posedge clk) begin
        if (QUIET_AGE != 0 && !fatal && quiet_age_reg >= QUIET_AGE && !age_restart) begin
          q_open_a : assert (!opening_a);
          q_open_b : assert (!opening_b);
        end
      end
    end
  endgenerate

`ifdef MARK_GUIDE
  // Steer the reach task to a long run with few faults. Only the witness is
  // searched under these assumptions.
  always @(*) begin
    assume (offer_a);
    assume (!offer_b);
    assume (!corrupt_ab && !corrupt_ba && !drop_ba);
    assume (ready_a && ready_b);
    if (!wrapped_a) assume (!mark_now_a);
  end
`endif

endmodule

// Header stamps of one direction

module tlr_fv_mark_stamp (
    input wire clk,
    input wire check,

    // Asking end, and the answering end's window
    input wire [ 3:0] expected,
    input wire [ 3:0] acked,
    input wire [ 3:0] written,
    input wire        head_valid,
    input wire [ 2:0] head_src,
    input wire [ 1:0] head_beat,
    input wire [15:0] head_data,
    input wire        out_valid,
    input wire        out_sof,
    input wire [15:0] out_data,

    // Answering end
    input wire        in_valid,
    input wire        in_sof,
    input wire [15:0] in_data,
    input wire        hdr_request,
    input wire        hdr_init,
    input wire [ 1:0] hdr_beat,
    input wire [ 3:0] hdr_seq,
    input wire [ 3:0] hdr_ack,
    input wire        verdict,
    input wire        verdict_init,
    input wire        verdict_open,
    input wire [ 3:0] verdict_seq,
    input wire [ 3:0] verdict_ack,
    input wire        target_held,
    input wire [ 3:0] target,
    input wire        peer_held,
    input wire [ 3:0] peer_seq,
    input wire        activate_held,
    input wire [ 3:0] activate_seq
);

  localparam [3:0] TYPE_RETRY_REQ = 4'h3;
  localparam [3:0] TYPE_INIT = 4'h5;
  localparam [2:0] SRC_INIT = 3'd0;
  localparam [2:0] SRC_RETRY_REQ = 3'd1;
  localparam [3:0] TARGET_LAG = 4'd4;
  localparam [3:0] PEER_LAG = 4'd6;

  // Find a header at each place on the way
  wire head_first = head_valid && head_beat == 2'd0;
  wire out_first = out_valid && out_sof;
  wire in_first = in_valid && in_sof;
  wire hdr_held = hdr_beat != 2'd0;
  wire verdict_held = verdict_open || verdict_init;

  // Stamp every header with the expected number it was sent with, one past
  // its acknowledge, and measure it behind the expected number now
  wire [3:0] head_behind = expected - head_data[15:12] - 4'd1;
  wire [3:0] out_behind = expected - out_data[15:12] - 4'd1;
  wire [3:0] in_behind = expected - in_data[15:12] - 4'd1;
  wire [3:0] hdr_behind = expected - hdr_ack - 4'd1;
  wire [3:0] verdict_behind = expected - verdict_ack - 4'd1;
  wire [3:0] acked_behind = expected - acked;

  // A retry request or init flit carries its stamp as its number
  wire head_numbered = head_src == SRC_RETRY_REQ || head_src == SRC_INIT;
  wire out_numbered = out_data[3:0] == TYPE_RETRY_REQ || out_data[3:0] == TYPE_INIT;
  wire in_numbered = in_data[3:0] == TYPE_RETRY_REQ || in_data[3:0] == TYPE_INIT;

  // Type each source
  reg [3:0] head_type;

  always @(*) begin
    case (head_src)
      SRC_INIT: head_type = TYPE_INIT;
      SRC_RETRY_REQ: head_type = TYPE_RETRY_REQ;
      3'd2: head_type = 4'h4;
      3'd5: head_type = 4'h2;
      default: head_type = 4'h1;
    endcase
  end

  // Measure the numbers held at the answering end
  wire [3:0] target_behind = expected - target;
  wire [3:0] peer_lag = written - peer_seq;
  wire [3:0] peer_behind = expected - peer_seq;
  wire [3:0] activate_lag = written - activate_seq;
  wire [3:0] activate_behind = expected - activate_seq;

  always @(posedge clk) begin
    if (check) begin
      // Stamps lie between the acknowledge pointer and the expected number
      if (head_first) i_stamp_head : assert (head_behind <= acked_behind);
      if (out_first) i_stamp_out : assert (out_behind <= acked_behind);
      if (in_first) i_stamp_in : assert (in_behind <= acked_behind);
      if (hdr_held) i_stamp_hdr : assert (hdr_behind <= acked_behind);
      if (verdict_held) i_stamp_verdict : assert (verdict_behind <= acked_behind);

      // Stamps never fall along the way
      if (verdict_held && hdr_held) i_order_verdict_hdr : assert (verdict_behind >= hdr_behind);
      if (verdict_held && in_first) i_order_verdict_in : assert (verdict_behind >= in_behind);
      if (verdict_held && out_first) i_order_verdict_out : assert (verdict_behind >= out_behind);
      if (verdict_held && head_first)
        i_order_verdict_head : assert (verdict_behind >= head_behind);
      if (hdr_held && in_first) i_order_hdr_in : assert (hdr_behind >= in_behind);
      if (hdr_held && out_first) i_order_hdr_out : assert (hdr_behind >= out_behind);
      if (hdr_held && head_first) i_order_hdr_head : assert (hdr_behind >= head_behind);
      if (in_first && out_first) i_order_in_out : assert (in_behind >= out_behind);
      if (in_first && head_first) i_order_in_head : assert (in_behind >= head_behind);
      if (out_first && head_first) i_order_out_head : assert (out_behind >= head_behind);

      // Numbered flits, whose type in the head follows the source
      if (head_first) i_number_type : assert (head_data[3:0] == head_type);
      if (head_first && head_numbered)
        i_number_head : assert (head_data[7:4] == head_data[15:12] + 4'd1);
      if (out_first && out_numbered)
        i_number_out : assert (out_data[7:4] == out_data[15:12] + 4'd1);
      if (in_first && in_numbered) i_number_in : assert (in_data[7:4] == in_data[15:12] + 4'd1);
      if (hdr_held && (hdr_request || hdr_init)) i_number_hdr : assert (hdr_seq == hdr_ack + 4'd1);
      if (verdict || verdict_init) i_number_verdict : assert (verdict_seq == verdict_ack + 4'd1);

      // Held rewind target and init numbers
      if (target_held) i_number_target : assert (target_behind <= TARGET_LAG);
      if (peer_held) i_number_peer : assert (peer_lag <= PEER_LAG && peer_behind <= peer_lag);
      if (activate_held)
        i_number_activate : assert (activate_lag <= PEER_LAG && activate_behind <= activate_lag);
    end
  end

endmodule
