#!/usr/bin/env python3
import argparse
import random

import reedsolo

N = 204
K = 188
NSYM = 16
T = 8
PRIM = 0x11D

# VECTOR KINDS
RANDOM_ERRORS = 0
MISCORRECTION = 1
RANDOM_PACKET = 2
SHORTENED_ROOT = 3


def gf_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a <<= 1
        if a & 0x100:
            a ^= PRIM
        b >>= 1
    return product


def poly_eval(coefficients, x):
    """Evaluate with the first coefficient as the highest power."""
    value = 0
    for c in coefficients:
        value = gf_mul(value, x) ^ c
    return value


def alpha_power(k):
    value = 1
    for _ in range(k):
        value = gf_mul(value, 2)
    return value


ROOTS = [alpha_power(i) for i in range(NSYM)]


def generator_poly():
    g = [1]
    for root in ROOTS:
        shifted = g + [0]
        scaled = [0] + [gf_mul(c, root) for c in g]
        g = [a ^ b for a, b in zip(shifted, scaled)]
    return g


def parity_by_division(message, g):
    remainder = list(message) + [0] * NSYM
    for i in range(len(message)):
        factor = remainder[i]
        if factor:
            for j in range(1, len(g)):
                remainder[i + j] ^= gf_mul(g[j], factor)
    return remainder[-NSYM:]


def is_codeword(word):
    return all(poly_eval(word, root) == 0 for root in ROOTS)


def check_convention(codec, rng):
    """reedsolo must match g(x) = (x + a^0)...(x + a^15) with byte 0 as the highest power."""
    g = generator_poly()
    for _ in range(20):
        message = bytes(rng.randrange(256) for _ in range(K))
        codeword = bytes(codec.encode(message))
        assert codeword[:K] == message
        assert list(codeword[K:]) == parity_by_division(message, g)
        assert is_codeword(codeword)


def corrupt(codeword, positions, rng):
    word = bytearray(codeword)
    for p in positions:
        word[p] ^= rng.randrange(1, 256)
    return word


def pick_positions(count, rng):
    """Random positions, often forcing byte 0 and a parity byte in."""
    positions = set()
    if count and rng.random() < 0.3:
        positions.add(0)
    if count > 1 and rng.random() < 0.3:
        positions.add(rng.randrange(K, N))
    while len(positions) < count:
        positions.add(rng.randrange(N))
    return sorted(positions)


def decide(codec, received):
    """Return the codeword reedsolo decodes to, or None when it reports failure."""
    try:
        _, full, _ = codec.decode(bytes(received))
    except reedsolo.ReedSolomonError:
        return None
    full = bytes(full)
    distance = sum(a != b for a, b in zip(full, received))
    assert distance <= T and is_codeword(full), "reedsolo returned a word outside the radius"
    return full


def weight17_codeword(codec, rng):
    """A codeword of the minimum distance, from a message with one non-zero byte."""
    while True:
        message = bytearray(K)
        message[rng.randrange(K)] = rng.randrange(1, 256)
        codeword = bytes(codec.encode(bytes(message)))
        if sum(b != 0 for b in codeword) == 2 * T + 1:
            return codeword


def shortened_remainder(degree, value, g):
    """value * x^degree mod g(x), as the 16 parity bytes that carry the same syndromes."""
    word = [value] + [0] * degree
    for i in range(len(word) - NSYM):
        factor = word[i]
        if factor:
            for j in range(1, len(g)):
                word[i + j] ^= gf_mul(g[j], factor)
            word[i] = 0
    return word[-NSYM:]


def record(kind, injected, received, decoded):
    if decoded is None:
        expected, fail = bytes(received), 1
    else:
        expected, fail = decoded, 0
    diffs = [a ^ b for a, b in zip(received, expected)]
    fixed = sum(d != 0 for d in diffs)
    bits = sum(bin(d).count("1") for d in diffs)
    fields = [str(kind), str(injected), str(fail), str(fixed), str(bits)]
    fields += [f"{b:02x}" for b in received]
    fields += [f"{b:02x}" for b in expected]
    return " ".join(fields)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--per-count", type=int, default=24)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    codec = reedsolo.RSCodec(NSYM, nsize=255, fcr=0, prim=PRIM, generator=2, c_exp=8)
    check_convention(codec, rng)

    lines = []
    status = {}

    def add(kind, injected, received):
        decoded = decide(codec, received)
        if kind == RANDOM_ERRORS and injected <= T:
            assert decoded is not None, "reedsolo failed within the radius"
        lines.append(record(kind, injected, received, decoded))
        key = (kind, injected, decoded is None)
        status[key] = status.get(key, 0) + 1

    # ERRORS WITHIN AND BEYOND THE RADIUS
    counts = list(range(0, T + 1)) * 2 + [T, T + 1] * 2 + list(range(T + 1, 17)) + [24, 40, 102, 204]
    for count in counts:
        for _ in range(args.per_count):
            message = bytes(rng.randrange(256) for _ in range(K))
            codeword = bytes(codec.encode(message))
            add(RANDOM_ERRORS, count, corrupt(codeword, pick_positions(count, rng), rng))

    # DECODING TO ANOTHER CODEWORD
    # Nine bytes of a weight-17 codeword added to c leave the word eight bytes from c + w.
    for _ in range(args.per_count):
        message = bytes(rng.randrange(256) for _ in range(K))
        codeword = bytes(codec.encode(message))
        other = weight17_codeword(codec, rng)
        support = [i for i, b in enumerate(other) if b]
        received = bytearray(codeword)
        for p in rng.sample(support, T + 1):
            received[p] ^= other[p]
        add(MISCORRECTION, T + 1, received)

    # ERROR IN THE SHORTENED PART
    # An error at a degree above 203 folds into the parity with the same
    # syndromes, so the locator gets one root that no received position has.
    g = generator_poly()
    for visible in range(T):
        for _ in range(max(1, args.per_count // 4)):
            message = bytes(rng.randrange(256) for _ in range(K))
            received = corrupt(codec.encode(message), pick_positions(visible, rng), rng)
            degree, value = rng.randrange(N, 255), rng.randrange(1, 256)
            folded = shortened_remainder(degree, value, g)
            for root in ROOTS:
                assert poly_eval(folded, root) == gf_mul(value, poly_eval([1] + [0] * degree, root))
            for i, b in enumerate(folded):
                received[K + i] ^= b
            add(SHORTENED_ROOT, visible + 1, received)

    # RANDOM BYTES
    for _ in range(args.per_count):
        add(RANDOM_PACKET, N, bytearray(rng.randrange(256) for _ in range(N)))

    rng.shuffle(lines)
    with open(args.out, "w") as handle:
        handle.write(f"{len(lines)}\n")
        handle.write("\n".join(lines) + "\n")

    for (kind, injected, failed), number in sorted(status.items()):
        print(f"kind {kind} errors {injected:3d} {'uncorrectable' if failed else 'decodable':13s} {number}")


if __name__ == "__main__":
    main()
