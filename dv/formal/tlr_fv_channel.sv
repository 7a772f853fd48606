// Lossy channel of one direction

module tlr_fv_channel (
    input wire clk,
    input wire rst_n,

    input wire [511:0] in_data,
    input wire         in_sof,
    input wire         in_valid,

    input wire drop,
    input wire corrupt,

    output wire [511:0] out_data,
    output wire         out_sof,
    output wire         out_valid
);

  // Decide a flit's fate on its first beat
  reg [1:0] beat_reg;
  reg drop_reg;
  reg corrupt_reg;

  wire flit_drop = in_sof ? drop : drop_reg;
  wire flit_corrupt = in_sof ? corrupt : corrupt_reg;
  wire last_beat = !in_sof && beat_reg == 2'd3;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= 2'd0;
      drop_reg <= 1'b0;
      corrupt_reg <= 1'b0;
    end else if (in_valid) begin
      beat_reg <= in_sof ? 2'd1 : beat_reg + 2'd1;
      drop_reg <= flit_drop;
      corrupt_reg <= flit_corrupt;
    end
  end

  // Invert one CRC bit so that the receiver sees a bad flit
  assign out_data = {in_data[511:481], in_data[480] ^ (flit_corrupt && last_beat), in_data[479:0]};
  assign out_sof = in_sof;
  assign out_valid = in_valid && !flit_drop;

endmodule
