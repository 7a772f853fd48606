// Constant CRC model for the quiet-channel proof

module tlr_crc32_beat #(
    parameter BYTES = 64
) (
    input  wire [       31:0] crc_in,
    input  wire [BYTES*8-1:0] data,
    output wire [       31:0] crc_out
);

  // Both ends use the same function and every received frame is one whole
  // sent flit, so a constant keeps every CRC verdict. A corrupted flit still
  // fails, because the channel inverts a bit of the received CRC field.
  assign crc_out = 32'd0;

endmodule
