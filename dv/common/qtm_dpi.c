/* Reference CRC for the testbench */
#include <stdint.h>
#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Return zlib's CRC-32 of the first len bytes of an open byte array */
unsigned int qtm_crc32(const svOpenArrayHandle bytes, int len) {
  uLong crc = crc32(0L, Z_NULL, 0);
  for (int i = 0; i < len; i++) {
    const unsigned char *p = (const unsigned char *)svGetArrElemPtr1(bytes, i);
    crc = crc32(crc, p, 1);
  }
  return (unsigned int)crc;
}

#ifdef __cplusplus
}
#endif
