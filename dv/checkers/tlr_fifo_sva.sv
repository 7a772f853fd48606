// Small FIFO checker

module tlr_fifo_sva #(
    parameter DEPTH = 4,
    parameter PTR_W = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   flush,
    input wire                   push,
    input wire                   pop,
    input wire                   empty,
    input wire                   full,
    input wire [$clog2(DEPTH):0] count,
    input wire [      PTR_W-1:0] wr_index_reg,
    input wire [      PTR_W-1:0] rd_index_reg
);

  localparam COUNT_W = $clog2(DEPTH) + 1;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Handshake rules
  a_no_overflow :
  assert property (!(push && full))
  else $error("FIFO pushed while full");

  a_no_underflow :
  assert property (!(pop && empty))
  else $error("FIFO popped while empty");

  // Indices stay inside the storage
  a_index_range :
  assert property (32'(wr_index_reg) < DEPTH && 32'(rd_index_reg) < DEPTH)
  else $error("FIFO index outside depth %0d", DEPTH);

  // Fill level
  a_count_range :
  assert property (count <= DEPTH_COUNT)
  else $error("FIFO count %0d above depth", count);

  a_flags :
  assert property ((empty == (count == 0)) && (full == (count == DEPTH_COUNT)))
  else $error("FIFO flags disagree with count %0d", count);

  a_flush :
  assert property (flush |=> empty)
  else $error("FIFO not empty after flush");

  a_count_step :
  assert property (!flush && !(pop && empty) && !(push && full) |=> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )))
  else $error("FIFO count stepped wrongly");

  // Cover a full FIFO
  c_fifo_full :
  cover property (full);

endmodule

bind tlr_fifo tlr_fifo_sva #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_sva (.*);
