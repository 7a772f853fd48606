// FIFO order harness

module tlr_fv_fifo #(
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire       push,
    input wire [7:0] push_data,
    input wire       pop,
    input wire       mark
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH) + 1;
  localparam [COUNT_W-1:0] FULL_LEVEL = DEPTH;

  // Start in reset
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  wire [7:0] pop_data;
  wire empty;
  wire full;
  wire [COUNT_W-1:0] count;

  tlr_fifo #(
      .WIDTH(8),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  // Model the fill level. A full FIFO refuses a push even when it is popped
  // in the same cycle.
  reg [COUNT_W-1:0] level_reg;

  wire accept = push && level_reg != FULL_LEVEL;
  wire take = pop && level_reg != {COUNT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || flush) level_reg <= {COUNT_W{1'b0}};
    else if (accept && !take) level_reg <= level_reg + 1'b1;
    else if (take && !accept) level_reg <= level_reg - 1'b1;
  end

  // Follow one accepted word, marked by the free input mark, and count the
  // words ahead of it
  reg tracking_reg;
  reg [7:0] tracked_reg;
  reg [COUNT_W-1:0] ahead_reg;
  reg [PTR_W-1:0] slot_reg;

  wire start = accept && mark && !tracking_reg;
  wire leave = tracking_reg && take && ahead_reg == {COUNT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tracking_reg <= 1'b0;
    end else if (start) begin
      tracking_reg <= 1'b1;
      tracked_reg <= push_data;
      ahead_reg <= level_reg - take;
      slot_reg <= u_fifo.wr_index_reg;
    end else if (leave) begin
      tracking_reg <= 1'b0;
    end else if (tracking_reg && take) begin
      ahead_reg <= ahead_reg - 1'b1;
    end
  end

  // Check the order, the fill level and the flags
  always @(posedge clk) begin
    if (started && rst_n) begin
      if (leave) p_order : assert (pop_data == tracked_reg);
      if (tracking_reg) p_kept : assert (ahead_reg < level_reg);
      p_count : assert (count == level_reg);
      p_empty : assert (empty == (level_reg == {COUNT_W{1'b0}}));
      p_full : assert (full == (level_reg == FULL_LEVEL));
    end
  end

  // Induction invariants
  wire [31:0] write_index = u_fifo.wr_index_reg;
  wire [31:0] read_index = u_fifo.rd_index_reg;
  wire [31:0] span = read_index + level_reg;
  wire [31:0] place = read_index + ahead_reg;
  wire [31:0] span_index = span >= DEPTH ? span - DEPTH : span;
  wire [31:0] place_index = place >= DEPTH ? place - DEPTH : place;

  always @(posedge clk) begin
    if (started && rst_n) begin
      i_level : assert (level_reg <= FULL_LEVEL);
      i_index : assert (write_index < DEPTH && read_index < DEPTH);
      i_span : assert (write_index == span_index);
      if (tracking_reg) begin
        i_slot : assert (slot_reg == place_index);
        i_word : assert (u_fifo.mem_reg[slot_reg] == tracked_reg);
      end
    end
  end

  // Witness the tracked word leaving the last slot after the FIFO was full
  // behind it, so that both indices wrap around it
  localparam [PTR_W-1:0] LAST_SLOT = DEPTH - 1;

  reg filled_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || start) filled_reg <= 1'b0;
    else if (tracking_reg && full) filled_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (started && rst_n) w_wrapped_order : assert (!(leave && filled_reg && slot_reg == LAST_SLOT));
  end

endmodule
