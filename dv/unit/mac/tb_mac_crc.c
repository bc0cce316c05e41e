/* =============================================================================
 * tb_mac_crc.c : zlib CRC-32 for the MAC testbench
 * ============================================================================= */

#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Continue a zlib CRC-32 over one byte; start from 0 */
unsigned int tb_crc32_byte(unsigned int crc, unsigned char value)
{
  return (unsigned int)crc32((uLong)crc, &value, 1);
}

#ifdef __cplusplus
}
#endif
