// Replay buffer checker

module tlr_rbuf_sva #(
    parameter SEQ_W = 8,
    parameter WINDOW = 64,
    parameter REPLAY_DEPTH = 4
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          link_reset,
    input wire                          halt,
    input wire                          wr_en,
    input wire                          wr_first,
    input wire [                   1:0] wr_beat,
    input wire [             SEQ_W-1:0] wr_ptr,
    input wire [             SEQ_W-1:0] ack_ptr,
    input wire                          window_full,
    input wire                          ack_valid,
    input wire [             SEQ_W-1:0] ack_seq,
    input wire                          ack_error,
    input wire                          rewind,
    input wire                          replay_active,
    input wire                          replay_valid,
    input wire                          replay_pop,
    input wire                          inject_ecc_single,
    input wire                          inject_ecc_double,
    input wire                          ecc_injected,
    input wire                          rd_issue,
    input wire [             SEQ_W-1:0] rd_seq_reg,
    input wire [                   1:0] rd_beat_reg,
    input wire                          stopped_reg,
    input wire [             SEQ_W-1:0] stop_seq_reg,
    input wire                          sram_valid_reg,
    input wire                          corr_valid_reg,
    input wire [$clog2(REPLAY_DEPTH):0] fifo_count,
    input wire                          ecc_corrected,
    input wire                          ecc_uncorrectable
);

  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [SEQ_W:0] WINDOW_LIMIT = WINDOW[SEQ_W:0];
  localparam [SEQ_W-1:0] WINDOW_SEQ = WINDOW[SEQ_W-1:0];

  default clocking cb @(posedge clk);
  endclocking

  // Track the NEW flit being written
  reg       partial_reg;
  reg [1:0] next_beat_reg;

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      partial_reg   <= 1'b0;
      next_beat_reg <= 2'd0;
    end else if (wr_en) begin
      partial_reg   <= wr_beat != 2'd3;
      next_beat_reg <= wr_beat + 2'd1;
    end
  end

  wire [SEQ_W-1:0] outstanding = wr_ptr - ack_ptr;
  wire [SEQ_W-1:0] read_distance = wr_ptr - rd_seq_reg;
  wire [SEQ_W-1:0] ack_distance = ack_seq - ack_ptr + SEQ_ONE;
  wire ack_outside = ack_distance > outstanding;
  wire [$clog2(REPLAY_DEPTH)+1:0] committed = fifo_count + sram_valid_reg + corr_valid_reg;

  // Window
  a_outstanding :
  assert property (disable iff (!rst_n) {1'b0, outstanding} <= WINDOW_LIMIT)
  else $error("outstanding %0d above the window", outstanding);

  a_window_full :
  assert property (disable iff (!rst_n) window_full == (outstanding == WINDOW_SEQ))
  else $error("window_full wrong at outstanding %0d", outstanding);

  // Writes
  a_write_first :
  assert property (disable iff (!rst_n) wr_en && wr_first |-> wr_beat == 2'd0 && !partial_reg)
  else $error("first beat written out of turn");

  a_write_order :
  assert property (disable iff (!rst_n) wr_en && !wr_first |-> partial_reg && wr_beat == next_beat_reg)
  else $error("beat %0d written out of order", wr_beat);

  a_inject :
  assert property (disable iff (!rst_n)
      ecc_injected == (wr_en && wr_first && (inject_ecc_single || inject_ecc_double)))
  else $error("ecc_injected does not follow the first beat write");

  // Port arbitration
  a_read_not_write :
  assert property (disable iff (!rst_n) !(rd_issue && wr_en))
  else $error("read issued in a write cycle");

  a_read_halt :
  assert property (disable iff (!rst_n) rd_issue |-> !halt)
  else $error("read issued while halted");

  a_read_complete :
  assert property (disable iff (!rst_n)
      rd_issue |-> read_distance != 0 && !(partial_reg && read_distance == SEQ_ONE))
  else $error("read of flit %0d before its four beats are written", rd_seq_reg);

  a_read_stopped :
  assert property (disable iff (!rst_n)
      rd_issue && stopped_reg |-> rd_seq_reg == stop_seq_reg && rd_beat_reg != 2'd0)
  else $error("read of flit %0d after an uncorrectable error", rd_seq_reg);

  a_read_credit :
  assert property (disable iff (!rst_n) committed <= REPLAY_DEPTH)
  else $error("reads in flight exceed the FIFO room");

  // Rewind. The link reset cycle blocks the write of the last beat but not the
  // boundary, and the reset clears the rewind and the partial flit alike.
  a_rewind_boundary :
  assert property (disable iff (!rst_n)
      rewind && !link_reset |-> !partial_reg || (wr_en && wr_beat == 2'd3))
  else $error("rewind while a NEW flit is partly written");

  // Acknowledge
  a_ack_error :
  assert property (disable iff (!rst_n) ack_valid && ack_outside && !link_reset |=> ack_error)
  else $error("out-of-range acknowledge not flagged");

  a_ack_no_error :
  assert property (disable iff (!rst_n) !(ack_valid && ack_outside) |=> !ack_error)
  else $error("spurious ack_error");

  a_ack_keeps_replay :
  assert property (disable iff (!rst_n)
      ack_valid && replay_valid && !replay_pop && !rewind && !link_reset |=> replay_valid)
  else $error("acknowledge disturbed the replay FIFO");

  a_ack_keeps_pointer :
  assert property (disable iff (!rst_n)
      ack_valid && !rd_issue && !wr_en && !rewind && !link_reset |=>
      $stable(
      rd_seq_reg
  ) && $stable(
      rd_beat_reg
  ))
  else $error("acknowledge moved the replay pointer");

  // Replay handshake
  a_pop_valid :
  assert property (disable iff (!rst_n) replay_pop |-> replay_valid)
  else $error("replay popped while empty");

  a_active :
  assert property (disable iff (!rst_n) replay_valid |-> replay_active)
  else $error("replay beat valid while replay_active is low");

  // Link reset
  a_link_reset :
  assert property (disable iff (!rst_n)
      link_reset |=> wr_ptr == 0 && ack_ptr == 0 && !replay_valid && !replay_active)
  else $error("link reset left state behind");

  // Replay place
  // A flit written while the link is down can meet a pending replay, which must
  // still resume from its own place rather than from the new write pointer.
  a_replay_keeps_place :
  assert property (disable iff (!rst_n)
      read_distance != 0 && !rewind && !link_reset && !(rd_issue && rd_beat_reg == 2'd3) |=>
      $stable(
      rd_seq_reg
  ))
  else $error("replay pointer left flit %0d before reading it", $past(rd_seq_reg));

  // Cover the window, the acknowledge wrap and replays
  wire [SEQ_W-1:0] ack_next = ack_seq + SEQ_ONE;
  wire ack_moves = ack_valid && !ack_outside && ack_distance != 0;

  c_window_full :
  cover property (disable iff (!rst_n || link_reset) window_full);

  c_ack_wrap_full :
  cover property (disable iff (!rst_n || link_reset)
      ack_moves && window_full && ack_next < ack_ptr);

  c_ack_in_replay :
  cover property (disable iff (!rst_n || link_reset) ack_moves && replay_active);

  c_rewind_in_replay :
  cover property (disable iff (!rst_n || link_reset) rewind && replay_active);

  // Cover ECC injection and correction
  c_ecc_inject_single :
  cover property (disable iff (!rst_n || link_reset) ecc_injected && !inject_ecc_double);

  c_ecc_inject_double :
  cover property (disable iff (!rst_n || link_reset) ecc_injected && inject_ecc_double);

  c_ecc_corrected_replay :
  cover property (disable iff (!rst_n || link_reset) ecc_corrected && replay_active);

  c_ecc_uncorrectable_replay :
  cover property (disable iff (!rst_n || link_reset) ecc_uncorrectable && replay_active);

endmodule

bind tlr_rbuf tlr_rbuf_sva #(
    .SEQ_W(SEQ_W),
    .WINDOW(WINDOW),
    .REPLAY_DEPTH(REPLAY_DEPTH)
) u_sva (.*);
