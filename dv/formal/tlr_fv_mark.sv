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
  localparam [3:0] TYPE_PROTOCOL = 4'h1;
  localparam OWED_W = 4;
  localparam [OWED_W-1:0] OWED_MAX = 4'd8;
  localparam [2:0] LINK_FATAL = 3'd4;
  localparam [2:0] SRC_NEW = 3'd4;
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

  // Offer flits, with the mark in byte 4 of the first beat of one of A's
  reg marked_reg;
  wire tx_sof_a;
  wire accept_a;
  wire mark_bit = tx_sof_a && mark_now && !marked_reg;
  wire mark_take = accept_a && mark_bit;
  wire [511:0] tx_data_a = {{(511 - MARK_BIT) {1'b0}}, mark_bit, {MARK_BIT{1'b0}}};

  // Link ends and channels
  wire [511:0] rx_data_b;
  wire deliver_b;

  tlr_fv_two_end #(
      .SEQ_W        (SEQ_W),
      .WINDOW       (WINDOW),
      .RETRY_TIMEOUT(RETRY_TIMEOUT),
      .INIT_TIMEOUT (INIT_TIMEOUT),
      .HOLDOFF_RESET(16'd0)
  ) u_ends (
      .clk           (clk),
      .rst_n         (rst_n),
      .offer_a       (offer_a),
      .offer_b       (offer_b),
      .tx_data_a     (tx_data_a),
      .tx_data_b     (512'd0),
      .tx_sof_a      (tx_sof_a),
      .tx_sof_b      (),
      .accept_a      (accept_a),
      .accept_b      (),
      .accepted_a    (),
      .accepted_b    (),
      .ready_a       (ready_a),
      .ready_b       (ready_b),
      .drop_ab       (drop_ab),
      .drop_ba       (drop_ba),
      .corrupt_ab    (corrupt_ab),
      .corrupt_ba    (corrupt_ba),
      .retrain_done_a(done_a),
      .retrain_done_b(done_b),
      .retrain_req_a (retrain_req_a),
      .retrain_req_b (retrain_req_b),
      .rx_data_a     (),
      .rx_data_b     (rx_data_b),
      .deliver_a     (),
      .deliver_b     (deliver_b),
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

  // Track the flits owed to B and the place of the mark among them
  reg [OWED_W-1:0] owed_reg;
  reg [OWED_W-1:0] ahead_reg;
  reg mark_done_reg;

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

  // Follow the marked flit into A's buffer and retire its number when A
  // assigns it again
  reg mark_numbered_reg;
  reg mark_retired_reg;
  reg [SEQ_W-1:0] mark_seq_reg;

  wire [SEQ_W-1:0] a_wr = u_ends.u_a.u_rbuf.wr_ptr_reg;
  wire [SEQ_W-1:0] a_ack = u_ends.u_a.u_rbuf.ack_ptr_reg;
  wire [SEQ_W-1:0] b_exp = u_ends.u_b.u_rx.expected_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_numbered_reg <= 1'b0;
      mark_retired_reg <= 1'b0;
    end else if (u_ends.u_a.buf_wr_first) begin
      if (u_ends.u_a.buf_wr_data[MARK_BIT] && !mark_numbered_reg) mark_numbered_reg <= 1'b1;
      if (mark_numbered_reg && a_wr == mark_seq_reg) mark_retired_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (u_ends.u_a.buf_wr_first && u_ends.u_a.buf_wr_data[MARK_BIT] && !mark_numbered_reg)
      mark_seq_reg <= a_wr;
  end

  // Place a copy of one of A's flits by its number. Copies lag B's expected
  // number by at most SPAN_LOW and A's write pointer leads it by at most
  // WINDOW, so a number in flight names one flit until A assigns it again.
  localparam SPAN_LOW = 6;
  localparam ORDER_SLACK = 5;
  function is_mark;
    input [SEQ_W-1:0] seq;
    begin
      is_mark = mark_numbered_reg && !mark_retired_reg && seq == mark_seq_reg;
    end
  endfunction

  function [4:0] span_offset;
    input [SEQ_W-1:0] seq;
    begin
      span_offset = {1'b0, seq - b_exp + SPAN_LOW[SEQ_W-1:0]};
    end
  endfunction

  function in_span;
    input [SEQ_W-1:0] seq;
    begin
      in_span = span_offset(seq) < span_offset(a_wr);
    end
  endfunction

  // Accept a header word as the buffer keeps it, or zero before its first write
  function word_ok;
    input [39:0] word;
    begin
      word_ok = word == 40'd0 || (word[3:0] == TYPE_PROTOCOL && word[31:8] == 24'd0 &&
          word[39:33] == 7'd0 && in_span(word[7:4]) && word[MARK_BIT] == is_mark(word[7:4]));
    end
  endfunction

  // Accept a first beat on its way, whatever its type
  function beat_ok;
    input [39:0] beat;
    begin
      beat_ok = beat[3:0] == TYPE_PROTOCOL ?
          (beat[11:8] == 4'd0 && in_span(beat[7:4]) && beat[MARK_BIT] == is_mark(beat[7:4])) :
          !beat[MARK_BIT];
    end
  endfunction

  // Collect the protocol copies in flight, far end first
  localparam COPIES = 10;
  wire [COPIES-1:0] copy_valid;
  wire [SEQ_W-1:0] copy_seq[0:COPIES-1];

  wire b_framing = u_ends.u_b.u_rx.beat_reg != 2'd0;
  wire b_in_first = u_ends.u_b.u_rx.in_valid_reg && u_ends.u_b.u_rx.in_sof_reg;
  wire a_out_first = u_ends.u_a.u_tx.out_valid_reg && u_ends.u_a.u_tx.out_sof_reg;
  wire a_head_first = u_ends.u_a.u_tx.head_valid_reg && u_ends.u_a.u_tx.head_beat_reg == 2'd0;
  wire a_head_fresh_new = a_head_first && u_ends.u_a.u_tx.head_fresh_reg &&
      u_ends.u_a.u_tx.head_src_reg == SRC_NEW;
  wire a_skid_first = u_ends.u_a.u_tx.skid_valid_reg && u_ends.u_a.u_tx.skid_first_reg;
  wire [1:0] a_fifo_rd = u_ends.u_a.u_rbuf.u_fifo.rd_index_reg;
  wire [2:0] a_fifo_count = u_ends.u_a.u_rbuf.u_fifo.count_reg;
  wire a_sram_first = u_ends.u_a.u_rbuf.sram_valid_reg && u_ends.u_a.u_rbuf.sram_sof_reg;
  wire a_corr_first = u_ends.u_a.u_rbuf.corr_valid_reg && u_ends.u_a.u_rbuf.corr_sof_reg;
  wire [39:0] a_sram_word = u_ends.u_a.u_rbuf.u_sram.u_data_lo.rd_keep_reg;

  assign copy_valid[0] = b_framing && u_ends.u_b.u_rx.hdr_protocol_reg;
  assign copy_seq[0] = u_ends.u_b.u_rx.hdr_seq_reg;
  assign copy_valid[1] = b_in_first && u_ends.u_b.u_rx.in_data_reg[3:0] == TYPE_PROTOCOL;
  assign copy_seq[1] = u_ends.u_b.u_rx.in_data_reg[7:4];
  assign copy_valid[2] = a_out_first && u_ends.u_a.u_tx.out_data_reg[3:0] == TYPE_PROTOCOL;
  assign copy_seq[2] = u_ends.u_a.u_tx.out_data_reg[7:4];
  assign copy_valid[3] = a_head_first && !a_head_fresh_new &&
      u_ends.u_a.u_tx.head_data_reg[3:0] == TYPE_PROTOCOL;
  assign copy_seq[3] = u_ends.u_a.u_tx.head_data_reg[7:4];

  genvar entry;
  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_fifo
      wire [1:0] index = a_fifo_rd + entry;
      wire [513:0] data = u_ends.u_a.u_rbuf.u_fifo.mem_reg[index];
      assign copy_valid[4+entry] = entry < a_fifo_count && data[512] && data[3:0] == TYPE_PROTOCOL;
      assign copy_seq[4+entry] = data[7:4];

      always @(posedge clk) begin
        if (rst_n && !fatal && entry < a_fifo_count) begin
          i_fifo_word : assert (data[512] ? word_ok(data[39:0]) : data[39:0] == 40'd0);
          i_fifo_clean : assert (!data[513]);
        end
      end
    end
  endgenerate

  assign copy_valid[8] = a_corr_first && u_ends.u_a.u_rbuf.corr_data_reg[3:0] == TYPE_PROTOCOL;
  assign copy_seq[8] = u_ends.u_a.u_rbuf.corr_data_reg[7:4];
  assign copy_valid[9] = a_sram_first && a_sram_word[3:0] == TYPE_PROTOCOL;
  assign copy_seq[9] = a_sram_word[7:4];

  // Keep later copies at most ORDER_SLACK numbers behind earlier ones
  genvar later;
  genvar earlier;
  generate
    for (later = 1; later < COPIES; later = later + 1) begin : g_later
      for (earlier = 0; earlier < later; earlier = earlier + 1) begin : g_earlier
        always @(posedge clk) begin
          if (rst_n && !fatal && copy_valid[later] && copy_valid[earlier]) begin
            i_copy_order : assert (span_offset(copy_seq[later]) + ORDER_SLACK >=
                span_offset(copy_seq[earlier]));
          end
        end
      end
    end
  endgenerate

  // Check the buffer words
  genvar word;
  generate
    for (word = 0; word < 4; word = word + 1) begin : g_word
      wire [39:0] data = u_ends.u_a.u_rbuf.u_sram.u_data_lo.mem[word];

      always @(posedge clk) begin
        if (rst_n && !fatal) begin
          i_word : assert (data == 40'd0 || (word_ok(data) && data[5:4] == word &&
              a_wr - 4'd1 - data[7:4] < 4'd4));
        end
      end
    end
  endgenerate

  // Sum the flits owed to B by where they are
  wire [SEQ_W-1:0] b_owed_numbered = a_wr - b_exp;
  wire b_out_first = u_ends.u_b.u_rx.out_busy_reg && u_ends.u_b.u_rx.out_beat_reg == 2'd0;
  wire b_out_sof = u_ends.u_b.u_rx.out_valid_reg && u_ends.u_b.u_rx.out_sof_reg;
  wire [OWED_W-1:0] a_pending = {3'd0, a_skid_first} + {3'd0, a_head_fresh_new};
  wire [OWED_W-1:0] b_leaving = {3'd0, b_out_first} + {3'd0, b_out_sof};
  wire mark_in_skid = a_skid_first && u_ends.u_a.u_tx.skid_data_reg[MARK_BIT];
  wire mark_in_head = a_head_fresh_new && u_ends.u_a.u_tx.head_data_reg[MARK_BIT];
  wire [SEQ_W-1:0] mark_distance = mark_seq_reg - b_exp;
  wire mark_passed = !(mark_distance < b_owed_numbered);
  wire [39:0] b_hold_first = u_ends.u_b.u_rx.hold_reg[{u_ends.u_b.u_rx.hold_wr_slot_reg, 2'd0}];
  wire [39:0] b_out_hold = u_ends.u_b.u_rx.hold_reg[{u_ends.u_b.u_rx.out_slot_reg, 2'd0}];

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
      if (u_ends.u_a.u_tx.skid_valid_reg && !u_ends.u_a.u_tx.skid_first_reg)
        i_skid_body : assert (!u_ends.u_a.u_tx.skid_data_reg[MARK_BIT]);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !fatal) begin
      // Window and far end's expected number
      i_window : assert (a_wr - a_ack <= 4'd4);
      i_window_pending : assert ({1'b0, a_wr - a_ack} + a_pending <= 5'd4);
      if (u_ends.u_a.u_tx.ready_reg && u_ends.u_a.u_tx.in_count_reg == 2'd0)
        i_window_ready : assert ({1'b0, a_wr - a_ack} + a_pending < 5'd4);
      i_window_full : assert (u_ends.u_a.u_rbuf.window_full_reg == (a_wr - a_ack == 4'd4));
      i_expected : assert (b_exp - a_ack <= a_wr - a_ack);

      // Flits owed and the place of the mark
      i_owed : assert (owed_reg == {1'b0, b_owed_numbered} + a_pending + b_leaving);
      i_leaving : assert (!(b_out_first && b_out_sof));
      if (!marked_reg) i_unmarked : assert (!mark_numbered_reg && !mark_done_reg && ahead_reg == 4'd0);
      if (mark_numbered_reg) i_numbered : assert (marked_reg);
      if (mark_retired_reg) i_retired : assert (mark_done_reg);
      if (mark_done_reg) i_done : assert (ahead_reg == 4'd0);
      if (mark_in_skid || mark_in_head) i_pending_mark : assert (marked_reg && !mark_numbered_reg);
      if (marked_reg && !mark_numbered_reg) begin
        i_pending_one : assert (mark_in_skid != mark_in_head);
        i_pending_ahead : assert (ahead_reg == {1'b0, b_owed_numbered} + b_leaving +
            {3'd0, mark_in_skid && a_head_fresh_new});
        i_pending_undone : assert (!mark_done_reg);
      end
      if (mark_numbered_reg && !mark_retired_reg && !mark_passed) begin
        i_mark_ahead : assert (ahead_reg == {1'b0, mark_distance} + b_leaving);
        i_mark_undone : assert (!mark_done_reg);
      end
      if (mark_numbered_reg && !mark_retired_reg && mark_passed && !mark_done_reg) begin
        i_mark_leaving : assert (mark_seq_reg == b_exp - 4'd1 && b_leaving == 4'd1 &&
            ahead_reg == 4'd0);
      end

      // Copies of A's flits
      if (a_head_fresh_new)
        i_head_new : assert (u_ends.u_a.u_tx.head_data_reg[3:0] == TYPE_PROTOCOL &&
            u_ends.u_a.u_tx.head_data_reg[7:4] == a_wr);
      if (a_head_first && !a_head_fresh_new)
        i_head : assert (beat_ok(u_ends.u_a.u_tx.head_data_reg[39:0]));
      if (a_out_first) i_out : assert (beat_ok(u_ends.u_a.u_tx.out_data_reg[39:0]));
      if (b_in_first) i_in : assert (beat_ok(u_ends.u_b.u_rx.in_data_reg[39:0]));
      if (u_ends.u_a.u_rbuf.sram_valid_reg) begin
        i_sram_sof : assert (u_ends.u_a.u_rbuf.sram_sof_reg ==
            u_ends.u_a.u_rbuf.u_sram.u_data_lo.rd_first_reg);
        if (u_ends.u_a.u_rbuf.sram_sof_reg) i_sram_word : assert (word_ok(a_sram_word));
      end
      if (u_ends.u_a.u_rbuf.corr_valid_reg) begin
        i_corr : assert (u_ends.u_a.u_rbuf.corr_sof_reg ?
            word_ok(u_ends.u_a.u_rbuf.corr_data_reg[39:0]) :
            u_ends.u_a.u_rbuf.corr_data_reg[39:0] == 40'd0);
        i_corr_clean : assert (!u_ends.u_a.u_rbuf.corr_poison_reg);
      end
      i_fifo_fill : assert ({1'b0, a_fifo_count} + {3'd0, u_ends.u_a.u_rbuf.sram_valid_reg} +
          {3'd0, u_ends.u_a.u_rbuf.corr_valid_reg} <= 4'd4);

      // Far end's framing, hold and delivery
      if (b_framing && u_ends.u_b.u_rx.hdr_protocol_reg) begin
        i_frame_seq : assert (in_span(u_ends.u_b.u_rx.hdr_seq_reg));
        i_frame_order : assert (u_ends.u_b.u_rx.hdr_in_order_reg ==
            (u_ends.u_b.u_rx.hdr_seq_reg == b_exp));
        i_frame_hold : assert (b_hold_first[MARK_BIT] == is_mark(u_ends.u_b.u_rx.hdr_seq_reg));
      end
      if (u_ends.u_b.u_rx.out_busy_reg) begin
        i_out_slot : assert (u_ends.u_b.u_rx.out_slot_reg != u_ends.u_b.u_rx.hold_wr_slot_reg);
        i_out_frame : assert (u_ends.u_b.u_rx.beat_reg <= u_ends.u_b.u_rx.out_beat_reg);
      end
      if (b_out_first) i_out_hold : assert (b_out_hold[MARK_BIT] == is_mark(b_exp - 4'd1));
      if (b_out_sof) begin
        i_out_sof : assert (u_ends.u_b.u_rx.out_busy_reg && u_ends.u_b.u_rx.out_beat_reg == 2'd1);
        i_out_data : assert (u_ends.u_b.u_rx.out_data_reg[MARK_BIT] == is_mark(b_exp - 4'd1));
      end
    end
  end

  // Collect B's acknowledges in flight, A's receiver first
  localparam ACKS = 5;
  wire [ACKS-1:0] ack_valid;
  wire [SEQ_W-1:0] ack_seq[0:ACKS-1];

  assign ack_valid[0] = u_ends.u_a.u_rx.ack_reg;
  assign ack_seq[0] = u_ends.u_a.u_rx.ack_seq_reg;
  assign ack_valid[1] = u_ends.u_a.u_rx.beat_reg != 2'd0 && u_ends.u_a.u_rx.hdr_ack_valid_reg;
  assign ack_seq[1] = u_ends.u_a.u_rx.hdr_ack_reg;
  assign ack_valid[2] = u_ends.u_a.u_rx.in_valid_reg && u_ends.u_a.u_rx.in_sof_reg &&
      u_ends.u_a.u_rx.in_data_reg[20];
  assign ack_seq[2] = u_ends.u_a.u_rx.in_data_reg[15:12];
  assign ack_valid[3] = u_ends.u_b.u_tx.out_valid_reg && u_ends.u_b.u_tx.out_sof_reg &&
      u_ends.u_b.u_tx.out_data_reg[20];
  assign ack_seq[3] = u_ends.u_b.u_tx.out_data_reg[15:12];
  assign ack_valid[4] = u_ends.u_b.u_tx.head_valid_reg && u_ends.u_b.u_tx.head_beat_reg == 2'd0 &&
      u_ends.u_b.u_tx.head_data_reg[20];
  assign ack_seq[4] = u_ends.u_b.u_tx.head_data_reg[15:12];

  // Keep every acknowledge between A's last one and B's expected number, in order
  generate
    for (later = 0; later < ACKS; later = later + 1) begin : g_ack
      always @(posedge clk) begin
        if (rst_n && !fatal && ack_valid[later]) begin
          i_ack_range : assert (ack_seq[later] + 4'd1 - a_ack <= b_exp - a_ack);
        end
      end

      for (earlier = 0; earlier < later; earlier = earlier + 1) begin : g_ack_earlier
        always @(posedge clk) begin
          if (rst_n && !fatal && ack_valid[later] && ack_valid[earlier]) begin
            i_ack_order : assert (ack_seq[later] + 4'd1 - a_ack >= ack_seq[earlier] + 4'd1 - a_ack);
          end
        end
      end
    end
  endgenerate

  // Keep the skid payloads zero outside the mark, as the buffer model requires
  localparam [511:0] MARK_MASK = 512'd1 << MARK_BIT;

  always @(posedge clk) begin
    if (rst_n) begin
      i_skid_zero_a : assert ((u_ends.u_a.u_tx.skid_data_reg & ~MARK_MASK) == 512'd0);
      i_skid_zero_b : assert (u_ends.u_b.u_tx.skid_data_reg == 512'd0);
    end
  end

  // Witness the mark delivered after the numbers wrapped and A replayed,
  // which the reach task must find
  reg [4:0] numbered_reg;
  reg late_reg;
  reg replayed_reg;
  wire numbered_now = u_ends.u_a.buf_wr_first;
  wire wrapped = numbered_reg > 5'd16;

  always @(posedge clk) begin
    if (!rst_n) begin
      numbered_reg <= 5'd0;
      late_reg <= 1'b0;
      replayed_reg <= 1'b0;
    end else begin
      if (numbered_now && numbered_reg != 5'd31) numbered_reg <= numbered_reg + 5'd1;
      if (mark_take && wrapped) late_reg <= 1'b1;
      if (u_ends.u_a.rewind && late_reg) replayed_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !fatal) begin
      w_mark_after_wrap : assert (!(deliver_mark && late_reg && replayed_reg));
    end
  end

`ifdef MARK_GUIDE
  // Steer the reach task to a long run with few faults. Only the witness is
  // searched under these assumptions.
  always @(*) begin
    assume (offer_a);
    assume (!offer_b);
    assume (!corrupt_ab && !corrupt_ba && !drop_ba);
    assume (ready_a && ready_b);
    if (!wrapped) assume (!mark_now);
  end
`endif

endmodule
