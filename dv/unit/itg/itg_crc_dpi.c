// zlib crc32 over the first bytes of a flit
#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

int itg_tb_crc32(const svBitVecVal* flit, int num_bytes) {
  unsigned char bytes[64];
  for (int index = 0; index < 64; index++) {
    bytes[index] = (unsigned char)(flit[index / 4] >> (8 * (index % 4)));
  }
  return (int)crc32(0L, bytes, (uInt)num_bytes);
}

#ifdef __cplusplus
}
#endif
