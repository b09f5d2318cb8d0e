#!/usr/bin/env python3
"""Reference model for memcpy_overlap.S."""

import argparse
import struct

M64 = (1 << 64) - 1
PRIME = 0x100000001b3


def checksum(buf):
    h = 0
    for (d,) in struct.iter_unpack("<Q", bytes(buf)):
        h = ((h ^ d) * PRIME) & M64
        h ^= h >> 29
    return h


# Slice assignment copies as if through a temporary buffer, like memmove.
def memmove(buf, d, s, n):
    buf[d:d + n] = buf[s:s + n]


# Copy one element at a time in ascending order, so that an overlapping
# source re-reads what was just written.
def copy_fwd(buf, d, s, n, width):
    for k in range(n):
        buf[d + k * width:d + (k + 1) * width] = buf[s + k * width:s + (k + 1) * width]


PHASES = [
    ("memmove", 8, 0, 200),
    ("memmove", 16, 40, 300),
    ("memmove", 101, 96, 150),
    ("memmove", 3, 10, 250),
    ("copy_fwd_b", 300, 297, 120),
    ("copy_fwd_d", 264, 256, 24),
    ("copy_fwd_w", 140, 128, 40),
    ("copy_fwd_b", 1, 0, 64),
    ("memmove", 0, 4, 500),
]


def main():
    argparse.ArgumentParser(
        description="Print MEMCPY_EXPECTED for memcpy_overlap.S by replaying its nine "
                    "copy phases on the 512-byte buffer.",
        epilog="Run it after a change to the phases and paste the value into "
               "MEMCPY_EXPECTED in memcpy_overlap.S.").parse_args()

    # Replay the phases and fold the checksums
    buf = bytearray((37 * i + 11) & 0xFF for i in range(512))
    fold = 0
    for fn, d, s, n in PHASES:
        if fn == "memmove":
            memmove(buf, d, s, n)
        else:
            copy_fwd(buf, d, s, n, {"copy_fwd_b": 1, "copy_fwd_w": 4, "copy_fwd_d": 8}[fn])
        fold = ((fold ^ checksum(buf)) * PRIME) & M64

    print("0x%016x" % fold)


if __name__ == "__main__":
    main()
