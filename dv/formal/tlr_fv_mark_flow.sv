// Marked flit of one direction

// Pick one direction's signals, sending end first
`define TLR_FV_FLOW_PATHS(NEAR, FAR, ACCEPT, SOF, DELIVER, RX_DATA) \
  assign accept = ACCEPT; \
  assign tx_sof = SOF; \
  assign deliver = DELIVER; \
  assign deliver_bit = RX_DATA[MARK_BIT]; \
  assign near_wr = NEAR.u_rbuf.wr_ptr_reg; \
  assign near_rd = NEAR.u_rbuf.rd_seq_reg; \
  assign near_wr_start = NEAR.u_rbuf.wr_start; \
  assign near_target_held = NEAR.u_rrsm.rewind_pending_reg && !NEAR.u_rrsm.init_target_reg; \
  assign near_target = NEAR.u_rrsm.rewind_seq_reg; \
  assign near_ack = NEAR.u_rbuf.ack_ptr_reg; \
  assign near_window_full = NEAR.u_rbuf.window_full_reg; \
  assign near_wr_first = NEAR.buf_wr_first; \
  assign near_wr_bit = NEAR.buf_wr_data[MARK_BIT]; \
  assign near_rewind = NEAR.rewind; \
  assign near_ready = NEAR.u_tx.ready_reg; \
  assign near_in_count = NEAR.u_tx.in_count_reg; \
  assign near_skid_valid = NEAR.u_tx.skid_valid_reg; \
  assign near_skid_first = NEAR.u_tx.skid_first_reg; \
  assign near_skid_data = NEAR.u_tx.skid_data_reg; \
  assign near_head_valid = NEAR.u_tx.head_valid_reg; \
  assign near_head_beat = NEAR.u_tx.head_beat_reg; \
  assign near_head_fresh = NEAR.u_tx.head_fresh_reg; \
  assign near_head_src = NEAR.u_tx.head_src_reg; \
  assign near_head_data = NEAR.u_tx.head_data_reg[39:0]; \
  assign near_out_valid = NEAR.u_tx.out_valid_reg; \
  assign near_out_sof = NEAR.u_tx.out_sof_reg; \
  assign near_out_data = NEAR.u_tx.out_data_reg[39:0]; \
  assign near_fifo_rd = NEAR.u_rbuf.u_fifo.rd_index_reg; \
  assign near_fifo_count = NEAR.u_rbuf.u_fifo.count_reg; \
  assign near_fifo_mem[0] = NEAR.u_rbuf.u_fifo.mem_reg[0]; \
  assign near_fifo_mem[1] = NEAR.u_rbuf.u_fifo.mem_reg[1]; \
  assign near_fifo_mem[2] = NEAR.u_rbuf.u_fifo.mem_reg[2]; \
  assign near_fifo_mem[3] = NEAR.u_rbuf.u_fifo.mem_reg[3]; \
  assign near_sram_valid = NEAR.u_rbuf.sram_valid_reg; \
  assign near_sram_sof = NEAR.u_rbuf.sram_sof_reg; \
  assign near_corr_valid = NEAR.u_rbuf.corr_valid_reg; \
  assign near_corr_sof = NEAR.u_rbuf.corr_sof_reg; \
  assign near_corr_data = NEAR.u_rbuf.corr_data_reg[39:0]; \
  assign near_corr_poison = NEAR.u_rbuf.corr_poison_reg; \
  assign near_ram_read = NEAR.u_rbuf.u_sram.u_data_lo.rd_keep_reg; \
  assign near_ram_first = NEAR.u_rbuf.u_sram.u_data_lo.rd_first_reg; \
  assign near_ram[0] = NEAR.u_rbuf.u_sram.u_data_lo.mem[0]; \
  assign near_ram[1] = NEAR.u_rbuf.u_sram.u_data_lo.mem[1]; \
  assign near_ram[2] = NEAR.u_rbuf.u_sram.u_data_lo.mem[2]; \
  assign near_ram[3] = NEAR.u_rbuf.u_sram.u_data_lo.mem[3]; \
  assign near_rx_ack = NEAR.u_rx.ack_reg; \
  assign near_rx_ack_seq = NEAR.u_rx.ack_seq_reg; \
  assign near_rx_framing = NEAR.u_rx.beat_reg != 2'd0; \
  assign near_rx_hdr_ack_valid = NEAR.u_rx.hdr_ack_valid_reg; \
  assign near_rx_hdr_ack = NEAR.u_rx.hdr_ack_reg; \
  assign near_rx_in_first = NEAR.u_rx.in_valid_reg && NEAR.u_rx.in_sof_reg; \
  assign near_rx_in_data = NEAR.u_rx.in_data_reg[39:0]; \
  assign far_exp = FAR.u_rx.expected_reg; \
  assign far_framing = FAR.u_rx.beat_reg != 2'd0; \
  assign far_hdr_protocol = FAR.u_rx.hdr_protocol_reg; \
  assign far_hdr_seq = FAR.u_rx.hdr_seq_reg; \
  assign far_hdr_in_order = FAR.u_rx.hdr_in_order_reg; \
  assign far_in_first = FAR.u_rx.in_valid_reg && FAR.u_rx.in_sof_reg; \
  assign far_in_data = FAR.u_rx.in_data_reg[39:0]; \
  assign far_out_busy = FAR.u_rx.out_busy_reg; \
  assign far_out_beat = FAR.u_rx.out_beat_reg; \
  assign far_out_valid = FAR.u_rx.out_valid_reg; \
  assign far_out_sof = FAR.u_rx.out_sof_reg; \
  assign far_out_bit = FAR.u_rx.out_data_reg[MARK_BIT]; \
  assign far_beat = FAR.u_rx.beat_reg; \
  assign far_hold_wr_slot = FAR.u_rx.hold_wr_slot_reg; \
  assign far_out_slot = FAR.u_rx.out_slot_reg; \
  assign far_hold_first_bit = FAR.u_rx.hold_reg[{FAR.u_rx.hold_wr_slot_reg, 2'd0}][MARK_BIT]; \
  assign far_out_hold_bit = FAR.u_rx.hold_reg[{FAR.u_rx.out_slot_reg, 2'd0}][MARK_BIT]; \
  assign far_tx_out_first = FAR.u_tx.out_valid_reg && FAR.u_tx.out_sof_reg; \
  assign far_tx_out_data = FAR.u_tx.out_data_reg[39:0]; \
  assign far_tx_head_first = FAR.u_tx.head_valid_reg && FAR.u_tx.head_beat_reg == 2'd0; \
  assign far_tx_head_data = FAR.u_tx.head_data_reg[39:0];

module tlr_fv_mark_flow #(
    // 0 follows A's flits to B, 1 follows B's flits to A
    parameter DIR = 0
) (
    input  wire clk,
    input  wire rst_n,
    input  wire fatal,
    input  wire mark_now,
    output wire mark_bit,
    output wire wrapped
);

  localparam SEQ_W = 4;
  localparam MARK_BIT = 32;
  localparam [3:0] TYPE_PROTOCOL = 4'h1;
  localparam OWED_W = 4;
  localparam [OWED_W-1:0] OWED_MAX = 4'd8;
  localparam [2:0] SRC_NEW = 3'd4;

  // Direction's signals
  wire accept;
  wire tx_sof;
  wire deliver;
  wire deliver_bit;
  wire [SEQ_W-1:0] near_wr;
  wire [SEQ_W-1:0] near_rd;
  wire near_wr_start;
  wire near_target_held;
  wire [SEQ_W-1:0] near_target;
  wire [SEQ_W-1:0] near_ack;
  wire near_window_full;
  wire near_wr_first;
  wire near_wr_bit;
  wire near_rewind;
  wire near_ready;
  wire [1:0] near_in_count;
  wire near_skid_valid;
  wire near_skid_first;
  wire [511:0] near_skid_data;
  wire near_head_valid;
  wire [1:0] near_head_beat;
  wire near_head_fresh;
  wire [2:0] near_head_src;
  wire [39:0] near_head_data;
  wire near_out_valid;
  wire near_out_sof;
  wire [39:0] near_out_data;
  wire [1:0] near_fifo_rd;
  wire [2:0] near_fifo_count;
  wire [513:0] near_fifo_mem[0:3];
  wire near_sram_valid;
  wire near_sram_sof;
  wire near_corr_valid;
  wire near_corr_sof;
  wire [39:0] near_corr_data;
  wire near_corr_poison;
  wire [39:0] near_ram_read;
  wire near_ram_first;
  wire [39:0] near_ram[0:3];
  wire near_rx_ack;
  wire [SEQ_W-1:0] near_rx_ack_seq;
  wire near_rx_framing;
  wire near_rx_hdr_ack_valid;
  wire [SEQ_W-1:0] near_rx_hdr_ack;
  wire near_rx_in_first;
  wire [39:0] near_rx_in_data;
  wire [SEQ_W-1:0] far_exp;
  wire far_framing;
  wire far_hdr_protocol;
  wire [SEQ_W-1:0] far_hdr_seq;
  wire far_hdr_in_order;
  wire far_in_first;
  wire [39:0] far_in_data;
  wire far_out_busy;
  wire [1:0] far_out_beat;
  wire far_out_valid;
  wire far_out_sof;
  wire far_out_bit;
  wire [1:0] far_beat;
  wire far_hold_wr_slot;
  wire far_out_slot;
  wire far_hold_first_bit;
  wire far_out_hold_bit;
  wire far_tx_out_first;
  wire [39:0] far_tx_out_data;
  wire far_tx_head_first;
  wire [39:0] far_tx_head_data;

  generate
    if (DIR == 0) begin : g_ab
      `TLR_FV_FLOW_PATHS(u_ends.u_a, u_ends.u_b, u_ends.accept_a, u_ends.tx_sof_a,
                         u_ends.deliver_b, u_ends.rx_data_b)
    end else begin : g_ba
      `TLR_FV_FLOW_PATHS(u_ends.u_b, u_ends.u_a, u_ends.accept_b, u_ends.tx_sof_b,
                         u_ends.deliver_a, u_ends.rx_data_a)
    end
  endgenerate

  // Mark one flit by its first beat
  reg marked_reg;
  wire mark_take = accept && mark_bit;

  assign mark_bit = tx_sof && mark_now && !marked_reg;

  // Track the flits owed to the far end and the place of the mark among them
  reg [OWED_W-1:0] owed_reg;
  reg [OWED_W-1:0] ahead_reg;
  reg mark_done_reg;

  wire deliver_mark = deliver && deliver_bit;
  wire [OWED_W-1:0] owed_next = owed_reg + {{(OWED_W - 1) {1'b0}}, accept} -
      {{(OWED_W - 1) {1'b0}}, deliver};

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
        ahead_reg  <= owed_reg - {{(OWED_W - 1) {1'b0}}, deliver};
      end else if (deliver && ahead_reg != {OWED_W{1'b0}}) begin
        ahead_reg <= ahead_reg - {{(OWED_W - 1) {1'b0}}, 1'b1};
      end
      if (deliver_mark) mark_done_reg <= 1'b1;
    end
  end

  // Deliver the mark once, after the flits ahead of it and before the rest
  wire mark_due = marked_reg && !mark_done_reg && ahead_reg == {OWED_W{1'b0}};

  always @(posedge clk) begin
    if (rst_n && !fatal) begin
      if (deliver) p1_owed : assert (owed_reg != {OWED_W{1'b0}});
      if (deliver && mark_due) p1_mark_in_turn : assert (deliver_mark);
      if (deliver_mark) p1_mark_once : assert (mark_due);
      p1_owed_bound : assert (owed_reg <= OWED_MAX);
    end
  end

  // Follow the marked flit into the buffer and retire its number when the
  // near end assigns it again
  reg mark_numbered_reg;
  reg mark_retired_reg;
  reg [SEQ_W-1:0] mark_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_numbered_reg <= 1'b0;
      mark_retired_reg <= 1'b0;
    end else if (near_wr_first) begin
      if (near_wr_bit && !mark_numbered_reg) mark_numbered_reg <= 1'b1;
      if (mark_numbered_reg && near_wr == mark_seq_reg) mark_retired_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (near_wr_first && near_wr_bit && !mark_numbered_reg) mark_seq_reg <= near_wr;
  end

  // Place a copy of a flit by its number. Copies lag the far end's expected
  // number by at most SPAN_LOW and the write pointer leads it by at most
  // WINDOW, so a number in flight names one flit until it is assigned again.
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
      span_offset = {1'b0, seq - far_exp + SPAN_LOW[SEQ_W-1:0]};
    end
  endfunction

  function in_span;
    input [SEQ_W-1:0] seq;
    begin
      in_span = span_offset(seq) < span_offset(near_wr);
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

  wire near_out_first = near_out_valid && near_out_sof;
  wire near_head_first = near_head_valid && near_head_beat == 2'd0;
  wire near_head_fresh_new = near_head_first && near_head_fresh && near_head_src == SRC_NEW;
  wire near_skid_head = near_skid_valid && near_skid_first;
  wire near_sram_first = near_sram_valid && near_sram_sof;
  wire near_corr_first = near_corr_valid && near_corr_sof;

  assign copy_valid[0] = far_framing && far_hdr_protocol;
  assign copy_seq[0] = far_hdr_seq;
  assign copy_valid[1] = far_in_first && far_in_data[3:0] == TYPE_PROTOCOL;
  assign copy_seq[1] = far_in_data[7:4];
  assign copy_valid[2] = near_out_first && near_out_data[3:0] == TYPE_PROTOCOL;
  assign copy_seq[2] = near_out_data[7:4];
  assign copy_valid[3] = near_head_first && !near_head_fresh_new &&
      near_head_data[3:0] == TYPE_PROTOCOL;
  assign copy_seq[3] = near_head_data[7:4];

  genvar entry;
  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_fifo
      wire [1:0] index = near_fifo_rd + entry;
      wire [513:0] data = near_fifo_mem[index];
      assign copy_valid[4+entry] = entry < near_fifo_count && data[512] &&
          data[3:0] == TYPE_PROTOCOL;
      assign copy_seq[4+entry] = data[7:4];

      always @(posedge clk) begin
        if (rst_n && !fatal && entry < near_fifo_count) begin
          i_fifo_word : assert (data[512] ? word_ok(data[39:0]) : data[39:0] == 40'd0);
          if (data[512]) i_fifo_live : assert (data[39:0] != 40'd0);
          i_fifo_clean : assert (!data[513]);
        end
      end
    end
  endgenerate

  assign copy_valid[8] = near_corr_first && near_corr_data[3:0] == TYPE_PROTOCOL;
  assign copy_seq[8] = near_corr_data[7:4];
  assign copy_valid[9] = near_sram_first && near_ram_read[3:0] == TYPE_PROTOCOL;
  assign copy_seq[9] = near_ram_read[7:4];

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

  // Count the numbers assigned since reset up to a wrap, which tells the
  // buffer words that have been written. Replay reads only reach assigned
  // numbers, so they read written words.
  reg [4:0] assigned_reg;

  always @(posedge clk) begin
    if (!rst_n) assigned_reg <= 5'd0;
    else if (near_wr_start && assigned_reg != 5'd16) assigned_reg <= assigned_reg + 5'd1;
  end

  always @(posedge clk) begin
    if (rst_n && !fatal) begin
      i_assigned : assert (assigned_reg <= 5'd16);
      if (assigned_reg < 5'd16) begin
        i_assigned_wr : assert (near_wr == assigned_reg[3:0]);
        i_read_assigned : assert (near_wr - near_rd <= near_wr);
        i_ack_assigned : assert (near_wr - near_ack <= near_wr);
        if (near_target_held) i_target_assigned : assert (near_wr - near_target <= near_wr);
      end
    end
  end

  // Check the buffer words, and that every number in the window has its word
  genvar word;
  generate
    for (word = 0; word < 4; word = word + 1) begin : g_word
      wire [39:0] data = near_ram[word];
      wire [SEQ_W-1:0] offset = {2'd0, word[1:0] - near_ack[1:0]};
      wire live = offset < near_wr - near_ack;

      always @(posedge clk) begin
        if (rst_n && !fatal) begin
          i_word : assert (data == 40'd0 || (word_ok(data) && data[5:4] == word &&
              near_wr - 4'd1 - data[7:4] < 4'd4));
          if (live) i_word_live : assert (data != 40'd0 && data[7:4] == near_ack + offset);
          if (assigned_reg >= 5'd4 || word < assigned_reg) i_word_filled : assert (data != 40'd0);
        end
      end
    end
  endgenerate

  // Sum the flits owed to the far end by where they are
  wire [SEQ_W-1:0] owed_numbered = near_wr - far_exp;
  wire far_out_first = far_out_busy && far_out_beat == 2'd0;
  wire far_out_head = far_out_valid && far_out_sof;
  wire [OWED_W-1:0] near_pending = {3'd0, near_skid_head} + {3'd0, near_head_fresh_new};
  wire [OWED_W-1:0] far_leaving = {3'd0, far_out_first} + {3'd0, far_out_head};
  wire mark_in_skid = near_skid_head && near_skid_data[MARK_BIT];
  wire mark_in_head = near_head_fresh_new && near_head_data[MARK_BIT];
  wire [SEQ_W-1:0] mark_distance = mark_seq_reg - far_exp;
  wire mark_passed = !(mark_distance < owed_numbered);

  always @(posedge clk) begin
    if (rst_n && near_skid_valid && !near_skid_first)
      i_skid_body : assert (!near_skid_data[MARK_BIT]);
  end

  always @(posedge clk) begin
    if (rst_n && !fatal) begin
      // Window and far end's expected number
      i_window : assert (near_wr - near_ack <= 4'd4);
      i_window_pending : assert ({1'b0, near_wr - near_ack} + near_pending <= 5'd4);
      if (near_ready && near_in_count == 2'd0)
        i_window_ready : assert ({1'b0, near_wr - near_ack} + near_pending < 5'd4);
      i_window_full : assert (near_window_full == (near_wr - near_ack == 4'd4));
      i_expected : assert (far_exp - near_ack <= near_wr - near_ack);

      // Flits owed and the place of the mark
      i_owed : assert (owed_reg == {1'b0, owed_numbered} + near_pending + far_leaving);
      i_leaving : assert (!(far_out_first && far_out_head));
      if (!marked_reg)
        i_unmarked : assert (!mark_numbered_reg && !mark_done_reg && ahead_reg == 4'd0);
      if (mark_numbered_reg) i_numbered : assert (marked_reg);
      if (mark_retired_reg) i_retired : assert (mark_done_reg);
      if (mark_done_reg) i_done : assert (ahead_reg == 4'd0);
      if (mark_in_skid || mark_in_head) i_pending_mark : assert (marked_reg && !mark_numbered_reg);
      if (marked_reg && !mark_numbered_reg) begin
        i_pending_one : assert (mark_in_skid != mark_in_head);
        i_pending_ahead : assert (ahead_reg == {1'b0, owed_numbered} + far_leaving +
            {3'd0, mark_in_skid && near_head_fresh_new});
        i_pending_undone : assert (!mark_done_reg);
      end
      if (mark_numbered_reg && !mark_retired_reg && !mark_passed) begin
        i_mark_ahead : assert (ahead_reg == {1'b0, mark_distance} + far_leaving);
        i_mark_undone : assert (!mark_done_reg);
      end
      if (mark_numbered_reg && !mark_retired_reg && mark_passed && !mark_done_reg) begin
        i_mark_leaving : assert (mark_seq_reg == far_exp - 4'd1 && far_leaving == 4'd1 &&
            ahead_reg == 4'd0);
      end

      // Copies of the near end's flits
      if (near_head_fresh_new)
        i_head_new : assert (near_head_data[3:0] == TYPE_PROTOCOL && near_head_data[7:4] == near_wr);
      if (near_head_first && !near_head_fresh_new) i_head : assert (beat_ok(near_head_data));
      if (near_out_first) i_out : assert (beat_ok(near_out_data));
      if (far_in_first) i_in : assert (beat_ok(far_in_data));
      if (near_sram_valid) begin
        i_sram_sof : assert (near_sram_sof == near_ram_first);
        if (near_sram_sof) i_sram_word : assert (word_ok(near_ram_read) && near_ram_read != 40'd0);
      end
      if (near_corr_valid) begin
        i_corr : assert (near_corr_sof ? word_ok(near_corr_data) : near_corr_data == 40'd0);
        i_corr_clean : assert (!near_corr_poison);
        if (near_corr_sof) i_corr_live : assert (near_corr_data != 40'd0);
      end
      i_fifo_fill : assert ({1'b0, near_fifo_count} + {3'd0, near_sram_valid} +
          {3'd0, near_corr_valid} <= 4'd4);

      // Far end's framing, hold and delivery
      if (far_framing && far_hdr_protocol) begin
        i_frame_seq : assert (in_span(far_hdr_seq));
        i_frame_order : assert (far_hdr_in_order == (far_hdr_seq == far_exp));
        i_frame_hold : assert (far_hold_first_bit == is_mark(far_hdr_seq));
      end
      if (far_out_busy) begin
        i_out_slot : assert (far_out_slot != far_hold_wr_slot);
        i_out_frame : assert (far_beat <= far_out_beat);
      end
      if (far_out_first) i_out_hold : assert (far_out_hold_bit == is_mark(far_exp - 4'd1));
      if (far_out_head) begin
        i_out_sof : assert (far_out_busy && far_out_beat == 2'd1);
        i_out_data : assert (far_out_bit == is_mark(far_exp - 4'd1));
      end
    end
  end

  // Collect the far end's acknowledges in flight, near receiver first
  localparam ACKS = 5;
  wire [ACKS-1:0] ack_valid;
  wire [SEQ_W-1:0] ack_seq[0:ACKS-1];

  assign ack_valid[0] = near_rx_ack;
  assign ack_seq[0] = near_rx_ack_seq;
  assign ack_valid[1] = near_rx_framing && near_rx_hdr_ack_valid;
  assign ack_seq[1] = near_rx_hdr_ack;
  assign ack_valid[2] = near_rx_in_first && near_rx_in_data[20];
  assign ack_seq[2] = near_rx_in_data[15:12];
  assign ack_valid[3] = far_tx_out_first && far_tx_out_data[20];
  assign ack_seq[3] = far_tx_out_data[15:12];
  assign ack_valid[4] = far_tx_head_first && far_tx_head_data[20];
  assign ack_seq[4] = far_tx_head_data[15:12];

  // Keep every acknowledge between the last one taken and the far end's
  // expected number, in order
  generate
    for (later = 0; later < ACKS; later = later + 1) begin : g_ack
      always @(posedge clk) begin
        if (rst_n && !fatal && ack_valid[later]) begin
          i_ack_range : assert (ack_seq[later] + 4'd1 - near_ack <= far_exp - near_ack);
        end
      end

      for (earlier = 0; earlier < later; earlier = earlier + 1) begin : g_ack_earlier
        always @(posedge clk) begin
          if (rst_n && !fatal && ack_valid[later] && ack_valid[earlier]) begin
            i_ack_order : assert (ack_seq[later] + 4'd1 - near_ack >=
                ack_seq[earlier] + 4'd1 - near_ack);
          end
        end
      end
    end
  endgenerate

  // Witness the mark delivered after the numbers wrapped and the near end
  // replayed, which the reach task must find
  reg [4:0] numbered_reg;
  reg late_reg;
  reg replayed_reg;

  assign wrapped = numbered_reg > 5'd16;

  always @(posedge clk) begin
    if (!rst_n) begin
      numbered_reg <= 5'd0;
      late_reg <= 1'b0;
      replayed_reg <= 1'b0;
    end else begin
      if (near_wr_first && numbered_reg != 5'd31) numbered_reg <= numbered_reg + 5'd1;
      if (mark_take && wrapped) late_reg <= 1'b1;
      if (near_rewind && late_reg) replayed_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !fatal) begin
      w_mark_after_wrap : assert (!(deliver_mark && late_reg && replayed_reg));
    end
  end

endmodule

`undef TLR_FV_FLOW_PATHS
