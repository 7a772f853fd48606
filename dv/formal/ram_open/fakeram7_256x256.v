// Open formal model of fakeram7_256x256

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  // Return any word on a read, because no property here depends on it
  (* anyseq *) wire [255:0] any_word;

  always @(posedge clk) begin
    if (ce_in) rd_out <= any_word;
  end

endmodule
