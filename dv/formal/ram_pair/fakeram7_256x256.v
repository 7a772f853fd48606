// Formal model of fakeram7_256x256 for the two-end proof

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  // Keep the sixteen words that a window of four flits uses, and only the
  // low bits that carry a header, a tag or their check bits. Every other
  // written bit must be zero, which the assertion below checks.
  localparam WORDS = 16;
  localparam KEEP_W = 40;

  reg [KEEP_W-1:0] mem[0:WORDS-1];
  reg [KEEP_W-1:0] rd_keep_reg;

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in[3:0]] <= wd_in[KEEP_W-1:0];
      rd_keep_reg <= mem[addr_in[3:0]];
    end
  end

  assign rd_out = {{(256 - KEEP_W) {1'b0}}, rd_keep_reg};

  // Check the kept depth and bits
  always @(posedge clk) begin
    if (ce_in) ram_depth : assert (addr_in < WORDS);
    if (ce_in && we_in) ram_bits : assert (wd_in[255:KEEP_W] == 0);
  end

endmodule
