// Simulation model of fakeram7_256x256

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  localparam BITS = 256;
  localparam WORDS = 256;

  reg [BITS-1:0] mem[0:WORDS-1];

  // Read the old word, then write
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end
  end

  // Invert one stored bit to model an upset
  // Integer arguments keep hierarchical calls simple, only their low bits are used.
  /* verilator lint_off UNUSEDSIGNAL */
  task flip_bit(input integer address, input integer bit_index);
    begin
      mem[address][bit_index] = ~mem[address][bit_index];
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
