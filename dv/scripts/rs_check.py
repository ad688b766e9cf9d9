#!/usr/bin/env python3
"""Check RS(204,188) codewords written by the reference model against reedsolo."""
import random
import sys

import reedsolo

PARITY = 16


def main():
    codec = reedsolo.RSCodec(PARITY, nsize=255, fcr=0, prim=0x11D, generator=2)
    lines = [line.strip() for line in open(sys.argv[1]) if line.strip()]
    if not lines:
        sys.exit("no codewords to check")
    rng = random.Random(5)
    bad = 0
    for number, line in enumerate(lines):
        code = bytes.fromhex(line)
        if len(code) != 204:
            sys.exit(f"codeword {number}: {len(code)} bytes")
        if bytes(codec.encode(code[:188])) != code:
            print(f"codeword {number}: parity differs from reedsolo")
            bad += 1
            continue
        damaged = bytearray(code)
        for position in rng.sample(range(204), 8):
            damaged[position] ^= rng.randrange(1, 256)
        decoded = codec.decode(bytes(damaged))[0]
        if bytes(decoded) != code[:188]:
            print(f"codeword {number}: reedsolo did not restore eight errors")
            bad += 1
    print(f"{len(lines) - bad} passed, {bad} failed")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
