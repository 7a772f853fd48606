// Check-free ECC encoder model for the quiet-channel proof

module tlr_secded_enc (
    input  wire [63:0] data,
    output wire [ 7:0] check
);

  assign check = 8'd0;

endmodule
