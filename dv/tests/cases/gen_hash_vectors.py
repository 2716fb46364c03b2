#!/usr/bin/env python3
"""Write hash_vectors.txt: row hashes of fixed keys and seeds.

Each line holds a 128-bit key, a seed and the four row hashes, in hex. Byte
i of the key is bits [8i+7:8i], so the key's hex text is the bytes in
reverse order. Row 0 comes from zlib, rows 1 to 3 from the reflected
CRC-32 below, written apart from the testbench model.
"""

import random
import sys
import zlib

POLYS = (0xEDB88320, 0x82F63B78, 0xEB31D82E, 0xD5828281)
COUNT = 64
SEED = 2024


def crc_reflected(poly, seed, data):
    crc = ~seed & 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (poly if crc & 1 else 0)
    return ~crc & 0xFFFFFFFF


def main(path):
    rng = random.Random(SEED)
    lines = ["# key seed row0 row1 row2 row3, written by gen_hash_vectors.py"]
    for n in range(COUNT):
        key = rng.getrandbits(128) if n >= 2 else (0 if n == 0 else (1 << 128) - 1)
        seed = 0 if n % 4 == 0 else rng.getrandbits(32)
        data = key.to_bytes(16, "little")
        rows = [zlib.crc32(data, seed) & 0xFFFFFFFF]
        rows += [crc_reflected(poly, seed, data) for poly in POLYS[1:]]
        if crc_reflected(POLYS[0], seed, data) != rows[0]:
            raise SystemExit("bitwise CRC-32 disagrees with zlib")
        lines.append(f"{key:032x} {seed:08x} " + " ".join(f"{h:08x}" for h in rows))
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"wrote {COUNT} vectors to {path}")


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "dv/tests/cases/hash_vectors.txt")
