// CRC-32 reference for the formal harnesses

localparam [31:0] FV_CRC_POLY = 32'hEDB8_8320;
localparam FV_FLIT_BITS = 2016;
localparam FV_HEAD_W = 24;
localparam FV_VAR_W = FV_HEAD_W + 32;

// Fold bits into the reflected CRC-32 state one at a time, least significant
// bit first, as zlib does. This is independent of the RTL mask table.
function [31:0] fv_crc_bits;
  input [31:0] crc;
  input [511:0] data;
  input integer count;
  integer index;
  reg [31:0] state;
  begin
    state = crc;
    for (index = 0; index < 512; index = index + 1) begin
      if (index < count) begin
        state = (state >> 1) ^ (FV_CRC_POLY & {32{state[0] ^ data[index]}});
      end
    end
    fv_crc_bits = state;
  end
endfunction

// CRC field of the all-zero flit
function [31:0] fv_crc_zero;
  input integer unused;
  begin
    fv_crc_zero = ~fv_crc_bits(fv_crc_bits(fv_crc_bits(fv_crc_bits(32'hFFFF_FFFF, 512'd0, 512),
        512'd0, 512), 512'd0, 512), 512'd0, 480);
  end
endfunction

// Tabulate what one set bit adds to the CRC field, for bits 23:0 and 511:480
// of each beat (entries 56 * beat + 0 to 23, and 56 * beat + 24 to 55). A bit
// at flit position p adds the polynomial shifted through the 2015 - p bits
// after it.
function [4*FV_VAR_W*32-1:0] fv_crc_terms;
  input integer unused;
  integer position;
  integer beat;
  integer offset;
  reg [31:0] term;
  begin
    fv_crc_terms = 0;
    term = FV_CRC_POLY;
    for (position = FV_FLIT_BITS - 1; position >= 0; position = position - 1) begin
      beat = position / 512;
      offset = position % 512;
      if (offset < FV_HEAD_W) fv_crc_terms[32*(FV_VAR_W*beat+offset)+:32] = term;
      if (offset >= 480) fv_crc_terms[32*(FV_VAR_W*beat+offset-480+FV_HEAD_W)+:32] = term;
      term = (term >> 1) ^ (FV_CRC_POLY & {32{term[0]}});
    end
  end
endfunction

localparam [31:0] FV_CRC_ZERO = fv_crc_zero(0);
localparam [4*FV_VAR_W*32-1:0] FV_CRC_TERMS = fv_crc_terms(0);

// CRC field of a flit that is zero apart from bits 23:0 and 511:480 of its
// beats, given as 56 bits per beat (beat 3 without its CRC field)
function [31:0] fv_crc_flit;
  input [4*FV_VAR_W-1:0] bits;
  integer index;
  begin
    fv_crc_flit = FV_CRC_ZERO;
    for (index = 0; index < 4 * FV_VAR_W; index = index + 1) begin
      if (index < 3 * FV_VAR_W + FV_HEAD_W && bits[index]) begin
        fv_crc_flit = fv_crc_flit ^ FV_CRC_TERMS[32*index+:32];
      end
    end
  end
endfunction
