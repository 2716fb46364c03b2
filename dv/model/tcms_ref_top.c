/* Top-level reference model helpers */

#include <stdint.h>
#include <zlib.h>

#include "svdpi.h"

/* Keep C linkage when a simulator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Unpack the low length bytes of a 128-bit key, byte 0 from bits [7:0] */
static void key_bytes(const svBitVecVal *key, unsigned char *bytes, unsigned length)
{
    for (unsigned i = 0; i < length && i < 16; i++) {
        bytes[i] = (unsigned char)((key[i / 4] >> (8 * (i % 4))) & 0xffu);
    }
}

/* Row 0 through zlib, which inverts the seed on entry and the result on exit */
unsigned int tcms_crc_zlib(unsigned int seed, const svBitVecVal *key, unsigned int length)
{
    unsigned char bytes[16];

    if (length > 16) {
        length = 16;
    }
    key_bytes(key, bytes, length);
    return (unsigned int)crc32((uLong)seed, bytes, (uInt)length);
}

/* Reflected CRC-32, one bit at a time */
unsigned int tcms_crc_bitwise(unsigned int poly, unsigned int seed, const svBitVecVal *key,
                              unsigned int length)
{
    unsigned char bytes[16];
    uint32_t crc = ~(uint32_t)seed;

    if (length > 16) {
        length = 16;
    }
    key_bytes(key, bytes, length);
    for (unsigned i = 0; i < length; i++) {
        crc ^= bytes[i];
        for (int bit = 0; bit < 8; bit++) {
            crc = (crc >> 1) ^ ((crc & 1u) ? (uint32_t)poly : 0u);
        }
    }
    return ~crc;
}

/* Same CRC through a byte table, as a second form of the algorithm */
unsigned int tcms_crc_table(unsigned int poly, unsigned int seed, const svBitVecVal *key,
                            unsigned int length)
{
    unsigned char bytes[16];
    uint32_t table[256];
    uint32_t crc = ~(uint32_t)seed;

    for (uint32_t value = 0; value < 256; value++) {
        uint32_t entry = value;
        for (int bit = 0; bit < 8; bit++) {
            entry = (entry >> 1) ^ ((entry & 1u) ? (uint32_t)poly : 0u);
        }
        table[value] = entry;
    }
    if (length > 16) {
        length = 16;
    }
    key_bytes(key, bytes, length);
    for (unsigned i = 0; i < length; i++) {
        crc = (crc >> 8) ^ table[(crc ^ bytes[i]) & 0xffu];
    }
    return ~crc;
}

#ifdef __cplusplus
}
#endif
