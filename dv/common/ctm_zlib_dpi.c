// zlib CRC-32 for testbenches

#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

// Continue a zlib CRC over one byte, starting from 0 for a new message
unsigned int ctm_zlib_crc32_byte(unsigned int crc, unsigned char data) {
  return (unsigned int)crc32(crc, &data, 1);
}

// Continue a zlib CRC over one 32-bit word sent as four little-endian bytes
unsigned int ctm_zlib_crc32_word(unsigned int crc, unsigned int word) {
  unsigned char bytes[4];
  bytes[0] = (unsigned char)(word & 0xffu);
  bytes[1] = (unsigned char)((word >> 8) & 0xffu);
  bytes[2] = (unsigned char)((word >> 16) & 0xffu);
  bytes[3] = (unsigned char)((word >> 24) & 0xffu);
  return (unsigned int)crc32(crc, bytes, 4);
}

#ifdef __cplusplus
}
#endif
