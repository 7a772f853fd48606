// Replay buffer

module tlr_rbuf #(
    parameter SEQ_W  = 8,
    parameter WINDOW = 64
) (
    input wire clk,
    input wire rst_n,
    input wire link_reset,
    input wire halt,

    // Write from the transmit head
    input wire         wr_en,
    input wire         wr_first,
    input wire [  1:0] wr_beat,
    input wire [511:0] wr_data,

    // Pointers
    output wire [SEQ_W-1:0] wr_ptr,
    output wire [SEQ_W-1:0] ack_ptr,
    output wire             window_full,

    // Received acknowledge
    input  wire             ack_valid,
    input  wire [SEQ_W-1:0] ack_seq,
    output wire             ack_error,

    // Rewind
    input  wire             rewind,
    input  wire [SEQ_W-1:0] rewind_seq,
    output wire             replay_active,

    // Replay FIFO
    output wire         replay_valid,
    output wire [511:0] replay_data,
    output wire         replay_sof,
    output wire         replay_poison,
    input  wire         replay_pop,

    // ECC injection and events
    input  wire             inject_ecc_single,
    input  wire             inject_ecc_double,
    output wire             ecc_injected,
    output wire             ecc_corrected,
    output wire             ecc_uncorrectable,
    output wire [SEQ_W-1:0] ecc_seq
);

  `include "tlr_defs.vh"

  localparam IDX_W = $clog2(WINDOW);
  localparam ADDR_W = 8;
  localparam REPLAY_DEPTH = 4;
  localparam COUNT_W = $clog2(REPLAY_DEPTH) + 1;
  localparam ENTRY_W = BEAT_W + 2;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [IDX_W-1:0] INDEX_ONE = 1;
  localparam [SEQ_W-1:0] WINDOW_SEQ = WINDOW[SEQ_W-1:0];
  localparam [COUNT_W:0] DEPTH_LIMIT = REPLAY_DEPTH;

  // Write and acknowledge pointers
  reg  [SEQ_W-1:0] wr_ptr_reg;
  reg  [SEQ_W-1:0] ack_ptr_reg;
  reg              window_full_reg;
  reg              ack_error_reg;

  wire             wr_start = wr_en && wr_first;
  wire [SEQ_W-1:0] outstanding = wr_ptr_reg - ack_ptr_reg;

  // The previous acknowledge (ack_ptr - 1) is at distance 0 and changes nothing.
  wire [SEQ_W-1:0] ack_distance = ack_seq - ack_ptr_reg + SEQ_ONE;
  wire             ack_in_range = ack_distance <= outstanding;

  wire [SEQ_W-1:0] wr_ptr_next = wr_start ? wr_ptr_reg + SEQ_ONE : wr_ptr_reg;
  wire [SEQ_W-1:0] ack_ptr_next = (ack_valid && ack_in_range) ? ack_seq + SEQ_ONE : ack_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      wr_ptr_reg      <= {SEQ_W{1'b0}};
      ack_ptr_reg     <= {SEQ_W{1'b0}};
      window_full_reg <= 1'b0;
      ack_error_reg   <= 1'b0;
    end else begin
      wr_ptr_reg      <= wr_ptr_next;
      ack_ptr_reg     <= ack_ptr_next;
      window_full_reg <= (wr_ptr_next - ack_ptr_next) == WINDOW_SEQ;
      ack_error_reg   <= ack_valid && !ack_in_range;
    end
  end

  assign wr_ptr = wr_ptr_reg;
  assign ack_ptr = ack_ptr_reg;
  assign window_full = window_full_reg;
  assign ack_error = ack_error_reg;

  // Write slot
  // Beats 1 to 3 belong to the flit before wr_ptr, which moved on at beat 0.
  wire [IDX_W-1:0] wr_index = wr_first ? wr_ptr_reg[IDX_W-1:0] : wr_ptr_reg[IDX_W-1:0] - INDEX_ONE;

  // Encode every lane
  wire [LANES*CHECK_W-1:0] wr_check;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_enc
      tlr_secded_enc u_enc (
          .data (wr_data[LANE_W*lane+:LANE_W]),
          .check(wr_check[CHECK_W*lane+:CHECK_W])
      );
    end
  endgenerate

  // Apply ECC injection to lane 0 of a first beat
  wire inject_any = inject_ecc_single || inject_ecc_double;
  wire [1:0] inject_bits = wr_start ? {inject_ecc_double, inject_any} : 2'b00;
  wire [WORD_W-1:0] wr_word = {wr_check, wr_data[BEAT_W-1:2], wr_data[1:0] ^ inject_bits};

  assign ecc_injected = wr_start && inject_any;

  // Replay read pointer
  reg [SEQ_W-1:0] rd_seq_reg;
  reg [1:0] rd_beat_reg;
  reg stopped_reg;
  reg [SEQ_W-1:0] stop_seq_reg;

  // Read pipeline
  reg sram_valid_reg;
  reg [SEQ_W-1:0] sram_seq_reg;
  reg sram_sof_reg;
  reg corr_valid_reg;
  reg corr_sof_reg;
  reg corr_poison_reg;
  reg [BEAT_W-1:0] corr_data_reg;

  wire [COUNT_W-1:0] fifo_count;
  wire fifo_empty;

  // Track a NEW flit with its first beat written and its last beat not yet
  reg wr_open_reg;

  always @(posedge clk) begin
    if (!rst_n || link_reset) wr_open_reg <= 1'b0;
    else if (wr_en) wr_open_reg <= wr_beat != 2'd3;
  end

  // Hold the replay off a flit still being written. Only a flit finished
  // while the link is out of ACTIVE can be written during a replay.
  wire rd_open_flit = wr_open_reg && (rd_seq_reg == wr_ptr_reg - SEQ_ONE);

  // Issue a read only when the FIFO has room for it and every read in flight
  wire [COUNT_W:0] fifo_committed = {1'b0, fifo_count} + {{COUNT_W{1'b0}}, sram_valid_reg} +
      {{COUNT_W{1'b0}}, corr_valid_reg};
  wire fifo_room = fifo_committed < DEPTH_LIMIT;
  wire rd_pending = rd_seq_reg != wr_ptr_reg;
  wire rd_allowed = !stopped_reg || (rd_seq_reg == stop_seq_reg);
  wire rd_issue = rd_pending && rd_allowed && fifo_room && !wr_en && !halt && !rd_open_flit;

  // Form the word addresses
  wire [ADDR_W-1:0] wr_addr;
  wire [ADDR_W-1:0] rd_addr;

  generate
    if (ADDR_W > IDX_W + 2) begin : g_addr_pad
      assign wr_addr = {{(ADDR_W - IDX_W - 2) {1'b0}}, wr_index, wr_beat};
      assign rd_addr = {{(ADDR_W - IDX_W - 2) {1'b0}}, rd_seq_reg[IDX_W-1:0], rd_beat_reg};
    end else begin : g_addr_full
      assign wr_addr = {wr_index, wr_beat};
      assign rd_addr = {rd_seq_reg[IDX_W-1:0], rd_beat_reg};
    end
  endgenerate

  // Drop words read past a stopped flit
  wire sram_keep = sram_valid_reg && !(stopped_reg && (sram_seq_reg != stop_seq_reg));
  wire word_single;
  wire word_double;
  wire stop_now = sram_keep && word_double;

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      rd_seq_reg  <= {SEQ_W{1'b0}};
      rd_beat_reg <= 2'd0;
      stopped_reg <= 1'b0;
    end else if (rewind) begin
      rd_seq_reg  <= rewind_seq;
      rd_beat_reg <= 2'd0;
      stopped_reg <= 1'b0;
    end else begin
      if (rd_issue) begin
        rd_beat_reg <= rd_beat_reg + 2'd1;
        if (rd_beat_reg == 2'd3) rd_seq_reg <= rd_seq_reg + SEQ_ONE;
      end else if (wr_start && !rd_pending) begin
        // Keep the idle replay pointer level with wr_ptr
        rd_seq_reg <= wr_ptr_next;
      end
      if (stop_now) stopped_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (stop_now) stop_seq_reg <= sram_seq_reg;
  end

  // SRAM port, write first
  wire [WORD_W-1:0] sram_rdata;

  tlr_sram_sp u_sram (
      .clk  (clk),
      .ce   (wr_en || rd_issue),
      .we   (wr_en),
      .addr (wr_en ? wr_addr : rd_addr),
      .wdata(wr_word),
      .rdata(sram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n || link_reset || rewind) sram_valid_reg <= 1'b0;
    else sram_valid_reg <= rd_issue;
  end

  always @(posedge clk) begin
    if (rd_issue) begin
      sram_seq_reg <= rd_seq_reg;
      sram_sof_reg <= rd_beat_reg == 2'd0;
    end
  end

  // Correct every lane
  wire [BEAT_W-1:0] corr_data;
  wire [ LANES-1:0] lane_single;
  wire [ LANES-1:0] lane_double;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_dec
      tlr_secded_dec u_dec (
          .codeword({sram_rdata[BEAT_W+CHECK_W*lane+:CHECK_W], sram_rdata[LANE_W*lane+:LANE_W]}),
          .data_out(corr_data[LANE_W*lane+:LANE_W]),
          .single  (lane_single[lane]),
          .double  (lane_double[lane])
      );
    end
  endgenerate

  assign word_single = |lane_single;
  assign word_double = |lane_double;

  // Correction stage
  reg ecc_corrected_reg;
  reg ecc_uncorrectable_reg;
  reg [SEQ_W-1:0] ecc_seq_reg;

  always @(posedge clk) begin
    if (!rst_n || link_reset || rewind) begin
      corr_valid_reg        <= 1'b0;
      ecc_corrected_reg     <= 1'b0;
      ecc_uncorrectable_reg <= 1'b0;
    end else begin
      corr_valid_reg        <= sram_keep;
      ecc_corrected_reg     <= sram_keep && word_single;
      ecc_uncorrectable_reg <= sram_keep && word_double;
    end
  end

  always @(posedge clk) begin
    if (sram_keep) begin
      corr_data_reg   <= corr_data;
      corr_sof_reg    <= sram_sof_reg;
      corr_poison_reg <= word_double;
      ecc_seq_reg     <= sram_seq_reg;
    end
  end

  assign ecc_corrected = ecc_corrected_reg;
  assign ecc_uncorrectable = ecc_uncorrectable_reg;
  assign ecc_seq = ecc_seq_reg;

  // Replay FIFO
  // A poisoned beat is zeroed on the way in to keep the FIFO output a plain register mux.
  wire [ENTRY_W-1:0] fifo_push_data = {
    corr_poison_reg, corr_sof_reg, corr_data_reg & {BEAT_W{!corr_poison_reg}}
  };
  wire [ENTRY_W-1:0] fifo_pop_data;

  // The read credit keeps the FIFO from overflowing, so its full flag is left to the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */

  tlr_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(REPLAY_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (link_reset || rewind),
      .push     (corr_valid_reg),
      .push_data(fifo_push_data),
      .pop      (replay_pop),
      .pop_data (fifo_pop_data),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  assign replay_valid = !fifo_empty;
  assign replay_data = fifo_pop_data[BEAT_W-1:0];
  assign replay_sof = fifo_pop_data[BEAT_W];
  assign replay_poison = fifo_pop_data[BEAT_W+1];

  assign replay_active = rd_pending || !fifo_empty || sram_valid_reg || corr_valid_reg;

endmodule
