// Small register FIFO

module tlr_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire             push,
    input wire [WIDTH-1:0] push_data,

    input  wire             pop,
    output wire [WIDTH-1:0] pop_data,

    output wire                   empty,
    output wire                   full,
    output wire [$clog2(DEPTH):0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH) + 1;
  localparam LAST = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_INDEX = LAST[PTR_W-1:0];

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_index_reg;
  reg [PTR_W-1:0] rd_index_reg;
  reg [COUNT_W-1:0] count_reg;

  // A full FIFO refuses a push even when it is popped in the same cycle. This
  // keeps pop off the write enables of every entry.
  wire do_pop = pop && !empty;
  wire do_push = push && !full;

  // Wrap the indices at DEPTH, which need not be a power of two
  wire [PTR_W-1:0] wr_index_next = (wr_index_reg == LAST_INDEX) ? {PTR_W{1'b0}} : wr_index_reg + 1'b1;
  wire [PTR_W-1:0] rd_index_next = (rd_index_reg == LAST_INDEX) ? {PTR_W{1'b0}} : rd_index_reg + 1'b1;

  // Storage
  always @(posedge clk) begin
    if (do_push) mem_reg[wr_index_reg] <= push_data;
  end

  // Pointers and fill level
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_index_reg <= {PTR_W{1'b0}};
      rd_index_reg <= {PTR_W{1'b0}};
      count_reg    <= {COUNT_W{1'b0}};
    end else begin
      if (do_push) wr_index_reg <= wr_index_next;
      if (do_pop) rd_index_reg <= rd_index_next;
      if (do_push && !do_pop) count_reg <= count_reg + 1'b1;
      else if (do_pop && !do_push) count_reg <= count_reg - 1'b1;
    end
  end

  assign pop_data = mem_reg[rd_index_reg];
  assign empty = count_reg == {COUNT_W{1'b0}};
  assign full = count_reg == DEPTH[COUNT_W-1:0];
  assign count = count_reg;

endmodule
