// Formal model of fakeram7_256x256 for the quiet-channel proof

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  // Keep the first beat of each of the four flits of a window, and only its
  // low bits, which carry the header. The other three beats of a flit carry
  // no data in the harness, so they must be written as zero.
  localparam WORDS = 4;
  localparam KEEP_W = 40;

  reg [KEEP_W-1:0] mem[0:WORDS-1];
  reg [KEEP_W-1:0] rd_keep_reg;
  reg rd_first_reg;

  wire first_beat = addr_in[1:0] == 2'd0;

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in && first_beat) mem[addr_in[3:2]] <= wd_in[KEEP_W-1:0];
      rd_keep_reg  <= mem[addr_in[3:2]];
      rd_first_reg <= first_beat;
    end
  end

  assign rd_out = {{(256 - KEEP_W) {1'b0}}, rd_first_reg ? rd_keep_reg : {KEEP_W{1'b0}}};

  // Check the kept depth and bits
  always @(posedge clk) begin
    if (ce_in) ram_depth : assert (addr_in < 8'd16);
    if (ce_in && we_in) ram_bits : assert (wd_in[255:KEEP_W] == 0);
    if (ce_in && we_in && !first_beat) ram_later_beats : assert (wd_in == 0);
  end

endmodule
