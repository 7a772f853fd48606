// Open formal model of fakeram7_256x32

module fakeram7_256x32 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [ 31:0] wd_in,
    output reg  [ 31:0] rd_out
);

  // Return any word on a read, because no property here depends on it
  (* anyseq *) wire [31:0] any_word;

  always @(posedge clk) begin
    if (ce_in) rd_out <= any_word;
  end

endmodule
