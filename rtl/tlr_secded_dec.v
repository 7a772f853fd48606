// Hsiao (72,64) SEC-DED decoder

module tlr_secded_dec (
    input  wire [71:0] codeword,
    output wire [63:0] data_out,
    output wire        single,
    // The port keeps its name although it is a C++ keyword.
    /* verilator lint_off SYMRSVDWORD */
    output wire        double
    /* verilator lint_on SYMRSVDWORD */
);

  // Same column codes as tlr_secded_enc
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

  wire [63:0] data_in = codeword[63:0];
  wire [ 7:0] check_in = codeword[71:64];

  // Compute the syndrome
  wire [ 7:0] check_calc;

  tlr_secded_enc u_enc (
      .data (data_in),
      .check(check_calc)
  );

  wire [ 7:0] syndrome = check_calc ^ check_in;

  // Match the syndrome against every data column
  wire [63:0] flip;

  genvar column;
  generate
    for (column = 0; column < 64; column = column + 1) begin : g_column
      assign flip[column] = syndrome == COLUMN_CODES[8*column+:8];
    end
  endgenerate

  // Classify
  wire syndrome_odd = ^syndrome;
  wire syndrome_zero = syndrome == 8'h00;
  wire check_error = syndrome_odd && ((syndrome & (syndrome - 8'h01)) == 8'h00);
  wire data_error = |flip;

  assign data_out = data_in ^ flip;
  assign single   = data_error || check_error;
  assign double   = !syndrome_zero && !single;

endmodule
