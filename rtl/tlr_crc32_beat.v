// CRC-32 update over a beat

module tlr_crc32_beat #(
    parameter BYTES = 64
) (
    input  wire [       31:0] crc_in,
    input  wire [BYTES*8-1:0] data,
    output wire [       31:0] crc_out
);

  `include "tlr_crc32_masks.vh"

  localparam STATE_W = 32;
  localparam IN_W = BYTES * 8 + STATE_W;

  wire [IN_W-1:0] crc_terms = {crc_in, data};

  // Reduce each state bit over its mask
  genvar out_index;
  generate
    for (out_index = 0; out_index < STATE_W; out_index = out_index + 1) begin : g_bit
      if (BYTES == 64) begin : g_full
        assign crc_out[out_index] = ^(crc_terms & CRC64_MASKS[out_index*IN_W+:IN_W]);
      end else begin : g_tail
        assign crc_out[out_index] = ^(crc_terms & CRC60_MASKS[out_index*IN_W+:IN_W]);
      end
    end
  endgenerate

endmodule
