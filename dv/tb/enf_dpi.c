#include <stdint.h>
#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

unsigned int enf_dpi_crc32(unsigned int crc, unsigned int word) {
  unsigned char bytes[4];

  bytes[0] = (unsigned char)(word & 0xffu);
  bytes[1] = (unsigned char)((word >> 8) & 0xffu);
  bytes[2] = (unsigned char)((word >> 16) & 0xffu);
  bytes[3] = (unsigned char)((word >> 24) & 0xffu);
  return (unsigned int)crc32((uLong)crc, bytes, 4);
}

#ifdef __cplusplus
}
#endif
