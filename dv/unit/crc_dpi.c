// CRC references for the hash test

#include <stdint.h>
#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

// Unpack a key given as four little-endian 32-bit words
static void key_bytes(uint32_t w0, uint32_t w1, uint32_t w2, uint32_t w3, unsigned char *bytes)
{
    const uint32_t words[4] = {w0, w1, w2, w3};
    for (int i = 0; i < 16; i++) {
        bytes[i] = (unsigned char)(words[i / 4] >> (8 * (i % 4)));
    }
}

// Row 0 through zlib
uint32_t hash_ref_zlib(uint32_t seed, uint32_t w0, uint32_t w1, uint32_t w2, uint32_t w3,
                       uint32_t length)
{
    unsigned char bytes[16];
    key_bytes(w0, w1, w2, w3, bytes);
    return (uint32_t)crc32((uLong)seed, bytes, (uInt)length);
}

// Any row, one bit at a time
uint32_t hash_ref_bitwise(uint32_t poly, uint32_t seed, uint32_t w0, uint32_t w1, uint32_t w2,
                          uint32_t w3, uint32_t length)
{
    unsigned char bytes[16];
    uint32_t crc = ~seed;
    key_bytes(w0, w1, w2, w3, bytes);
    for (uint32_t i = 0; i < length; i++) {
        crc ^= bytes[i];
        for (int shift = 0; shift < 8; shift++) {
            crc = (crc >> 1) ^ ((crc & 1u) ? poly : 0u);
        }
    }
    return ~crc;
}

#ifdef __cplusplus
}
#endif
