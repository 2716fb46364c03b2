// LPM hash references for the hash test

#include <stdint.h>
#include <string.h>
#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CRC32C_POLY 0x82F63B78u

static uint32_t crc32c_table[256];
static int crc32c_ready;

// Build the CRC-32C table once
static void crc32c_init(void)
{
    for (uint32_t n = 0; n < 256; n++) {
        uint32_t crc = n;
        for (int shift = 0; shift < 8; shift++) {
            crc = (crc & 1u) ? (crc >> 1) ^ CRC32C_POLY : crc >> 1;
        }
        crc32c_table[n] = crc;
    }
    crc32c_ready = 1;
}

// CRC-32C, a table lookup per byte
static uint32_t crc32c(const unsigned char *data, size_t length)
{
    uint32_t crc = 0xFFFFFFFFu;
    if (!crc32c_ready) {
        crc32c_init();
    }
    for (size_t i = 0; i < length; i++) {
        crc = crc32c_table[(crc ^ data[i]) & 0xFFu] ^ (crc >> 8);
    }
    return crc ^ 0xFFFFFFFFu;
}

// Message of a hash: the key cut to its top bits, least significant byte first, then one byte
static size_t hash_message(uint32_t key_lo, uint32_t key_hi, uint32_t key_width, uint32_t bits,
                           uint32_t last, unsigned char *message)
{
    uint64_t key = ((uint64_t)key_hi << 32) | key_lo;
    uint64_t width_mask = (key_width >= 64) ? ~0ull : ((1ull << key_width) - 1);
    uint64_t keep = 0;
    size_t key_bytes = (key_width + 7) / 8;
    if (bits >= key_width) {
        keep = width_mask;
    } else if (bits > 0) {
        keep = width_mask & ~((1ull << (key_width - bits)) - 1);
    }
    key &= keep;
    for (size_t i = 0; i < key_bytes; i++) {
        message[i] = (unsigned char)(key >> (8 * i));
    }
    message[key_bytes] = (unsigned char)last;
    return key_bytes + 1;
}

// Node hash of the stem of a level, through zlib
uint32_t lpm_node_crc_zlib(uint32_t key_lo, uint32_t key_hi, uint32_t key_width, uint32_t level)
{
    unsigned char message[9];
    size_t length = hash_message(key_lo, key_hi, key_width, 4 * level, level, message);
    return (uint32_t)crc32(0L, message, (uInt)length);
}

// Route hash of a prefix, through the table above
uint32_t lpm_route_crc_c(uint32_t key_lo, uint32_t key_hi, uint32_t key_width, uint32_t length)
{
    unsigned char message[9];
    size_t size = hash_message(key_lo, key_hi, key_width, length, length, message);
    return crc32c(message, size);
}

// Both CRCs of a text, for the check values
uint32_t lpm_text_crc32_zlib(const char *text)
{
    return (uint32_t)crc32(0L, (const unsigned char *)text, (uInt)strlen(text));
}

uint32_t lpm_text_crc32c_c(const char *text)
{
    return crc32c((const unsigned char *)text, strlen(text));
}

#ifdef __cplusplus
}
#endif
