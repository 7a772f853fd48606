// Hsiao (72,64) SEC-DED encoder

module tlr_secded_enc (
    input  wire [63:0] data,
    output wire [ 7:0] check
);

  // Data columns 0 to 55 are the weight-3 codes in ascending order of their
  // set rows, 56 to 63 the rotations of 8'h1f, so every row has 26 ones.
  // verilog_format: off
  localparam [511:0] COLUMN_CODES = {
    8'h8f, 8'hc7, 8'he3, 8'hf1, 8'hf8, 8'h7c, 8'h3e, 8'h1f,
    8'he0, 8'hd0, 8'hb0, 8'h70, 8'hc8, 8'ha8, 8'h68, 8'h98,
    8'h58, 8'h38, 8'hc4, 8'ha4, 8'h64, 8'h94, 8'h54, 8'h34,
    8'h8c, 8'h4c, 8'h2c, 8'h1c, 8'hc2, 8'ha2, 8'h62, 8'h92,
    8'h52, 8'h32, 8'h8a, 8'h4a, 8'h2a, 8'h1a, 8'h86, 8'h46,
    8'h26, 8'h16, 8'h0e, 8'hc1, 8'ha1, 8'h61, 8'h91, 8'h51,
    8'h31, 8'h89, 8'h49, 8'h29, 8'h19, 8'h85, 8'h45, 8'h25,
    8'h15, 8'h0d, 8'h83, 8'h43, 8'h23, 8'h13, 8'h0b, 8'h07
  };
  // verilog_format: on

  // Select the data bits of each row
  wire [63:0] row_terms[0:7];

  genvar row, column;
  generate
    for (row = 0; row < 8; row = row + 1) begin : g_row
      for (column = 0; column < 64; column = column + 1) begin : g_column
        assign row_terms[row][column] = data[column] & COLUMN_CODES[8*column+row];
      end
      assign check[row] = ^row_terms[row];
    end
  endgenerate

endmodule
