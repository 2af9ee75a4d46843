// CRC-32 reference for the flit checker, computed by zlib
#include <stdint.h>
#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

unsigned int ura_tb_crc32(const svBitVecVal* flit, int length) {
  unsigned char bytes[64];

  if (length < 0) length = 0;
  if (length > 64) length = 64;
  for (int i = 0; i < length; i++) {
    bytes[i] = (unsigned char)((flit[i / 4] >> (8 * (i % 4))) & 0xffu);
  }
  return (unsigned int)crc32(0L, bytes, (uInt)length);
}

#ifdef __cplusplus
}
#endif
