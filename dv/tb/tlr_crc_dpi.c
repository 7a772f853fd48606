/* zlib CRC-32 over DPI-C */

#include <stdint.h>
#include <zlib.h>

#include "svdpi.h"

/* Verilator compiles this file as C++, so keep C linkage for the DPI symbol. */
#ifdef __cplusplus
extern "C" {
#endif

/* Hash the first bytes of a packed flit, byte i at bits 8*i+7:8*i */
int tlr_crc32(const svBitVecVal* flit, int bytes) {
  unsigned char buffer[256];
  int i;

  if (bytes > 256) bytes = 256;
  for (i = 0; i < bytes; i++) buffer[i] = (unsigned char)(flit[i / 4] >> (8 * (i % 4)));
  return (int)crc32(0L, buffer, (uInt)bytes);
}

#ifdef __cplusplus
}
#endif
