// Formal model of fakeram7_256x32 for the quiet-channel proof

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  // The check model writes no check bits, so nothing is stored
  assign rd_out = 32'd0;

  always @(posedge clk) begin
    if (ce_in && we_in) ram_bits : assert (wd_in == 0);
  end

endmodule
