#!/usr/bin/env python3
"""Write fnp_rnet stimulus and expected reductions from the Reduction rules."""

import argparse
import random
import sys

import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
SIGN = 0x80000000
UPDATE_BITS = 48


def to_float32(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def from_float32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def add(x, y):
    """Add of two (present, bits) lanes with the present-bit rules."""
    x_present, x_bits = x
    y_present, y_bits = y
    if x_present and y_present:
        result = from_float32(sf.f32_add(to_float32(x_bits), to_float32(y_bits)))
        return 1, CANONICAL_NAN if is_nan32(result) else result
    if x_present:
        return x
    if y_present:
        return y
    return 0, 0


def reduce(lanes, group_log2):
    """Group of 2^g engines e = 2^g*k + r into output lane 4k + j, highest bit of r folded first."""
    engines = len(lanes) // 4
    size = 1 << group_log2
    out = [(0, 0)] * len(lanes)
    for k in range(engines // size):
        for j in range(4):
            terms = [lanes[4 * (size * k + r) + j] for r in range(size)]
            while len(terms) > 1:
                half = len(terms) // 2
                terms = [add(terms[i], terms[i + half]) for i in range(half)]
            out[4 * k + j] = terms[0]
    return out


def f32(sign, exp, man):
    return (sign << 31) | ((exp & 0xFF) << 23) | (man & 0x7FFFFF)


def random_value(rng, center):
    pick = rng.random()
    if pick < 0.03:
        return rng.choice((CANONICAL_NAN, 0x7F800001, 0xFFC00123, 0x7F800000, 0xFF800000))
    if pick < 0.12:
        return f32(rng.getrandbits(1), 0, rng.getrandbits(23) >> rng.randrange(23))
    if pick < 0.16:
        return rng.choice((0, SIGN))
    return f32(rng.getrandbits(1), max(1, min(254, center + int(rng.gauss(0, 6)))), rng.getrandbits(23))


def random_vector(rng, lanes, group_log2):
    """Partial sums with cancelling pairs, subnormals, NaN and absent lanes inside groups."""
    center = rng.choice((127, 127, 20, 3, 240))
    values = [random_value(rng, center) for _ in range(lanes)]
    present = [1] * lanes
    style = rng.random()
    size = 1 << group_log2
    engines = lanes // 4
    if style < 0.4 and size > 1:
        # Exact and near cancellation between members of one group
        for _ in range(lanes // 4):
            k = rng.randrange(engines // size)
            j = rng.randrange(4)
            r0, r1 = rng.sample(range(size), 2)
            a = 4 * (size * k + r0) + j
            b = 4 * (size * k + r1) + j
            values[b] = (values[a] ^ SIGN) + rng.choice((0, 0, 1, -1)) & 0xFFFFFFFF
    absent_rate = rng.choice((0.0, 0.1, 0.5, 0.95))
    for lane in range(lanes):
        if rng.random() < absent_rate:
            present[lane] = 0
    if rng.random() < 0.3:
        # A whole group absent
        k = rng.randrange(engines // size)
        for r in range(size):
            for j in range(4):
                present[4 * (size * k + r) + j] = 0
    return list(zip(present, values))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, default=128)
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    engine_bits = (args.lanes // 4).bit_length() - 1
    with open(args.out, "w", encoding="ascii") as out:
        for index in range(args.count):
            group_log2 = index % (engine_bits + 1) if index < 4 * (engine_bits + 1) else rng.randrange(engine_bits + 1)
            lanes = random_vector(rng, args.lanes, group_log2)
            expected = reduce(lanes, group_log2)
            out.write(f"{group_log2} {rng.getrandbits(UPDATE_BITS):012x}\n")
            out.write(" ".join(f"{p} {v:08x}" for p, v in lanes) + "\n")
            out.write(" ".join(f"{p} {v:08x}" for p, v in expected) + "\n")
    print(f"{args.count} reductions of {args.lanes} lanes written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
