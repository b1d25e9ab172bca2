#!/usr/bin/env python3
"""Write fnp_fp32_add stimulus and SoftFloat results, one add a line."""

import argparse
import random
import sys

import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
F32_INF = 0x7F800000
F32_MAX = 0x7F7FFFFF
SIGN = 0x80000000


def to_float32(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def from_float32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def fp32_add(a, b):
    """RN-even add with the project's NaN rule."""
    result = from_float32(sf.f32_add(to_float32(a), to_float32(b)))
    return CANONICAL_NAN if is_nan32(result) else result


def expected(a_present, a, b_present, b):
    if a_present and b_present:
        return 1, fp32_add(a, b)
    if a_present:
        return 1, a
    if b_present:
        return 1, b
    return 0, 0


def f32(sign, exp, man):
    return (sign << 31) | ((exp & 0xFF) << 23) | (man & 0x7FFFFF)


def directed_cases():
    cases = []

    def add(a, b, a_present=1, b_present=1):
        cases.append((a_present, a & 0xFFFFFFFF, b_present, b & 0xFFFFFFFF))
        cases.append((b_present, b & 0xFFFFFFFF, a_present, a & 0xFFFFFFFF))

    one = f32(0, 127, 0)
    specials = (0, SIGN, one, one | SIGN, F32_INF, F32_INF | SIGN, CANONICAL_NAN, 0x7F800001,
                0xFFC12345, F32_MAX, F32_MAX | SIGN, 1, 1 | SIGN, 0x007FFFFF, 0x00800000, 0x80800000)
    for a in specials:
        for b in specials:
            add(a, b)

    # Exact cancellation gives +0
    for value in (one, 1, 0x007FFFFF, 0x12345678, F32_MAX, 0x00800000):
        add(value, value ^ SIGN)

    # Subnormal sums, subnormal to normal and normal to subnormal
    add(0x00400000, 0x00400000)
    add(0x007FFFFF, 1)
    add(0x00800000, 0x80000001)
    add(0x00800001, 0x80800000)
    add(0x01000000, 0x80FFFFFF)
    add(0x00FFFFFF, 0x80800000)

    # Ties to even at every alignment distance, both signs
    for shift in range(0, 30):
        for man in (0, 1, 2, 3, 0x7FFFFF, 0x400000):
            big = f32(0, 150, man)
            small_exp = 150 - shift
            for small_man in (0, 0x400000, 0x000001, 0x7FFFFF):
                if small_exp > 0:
                    add(big, f32(0, small_exp, small_man))
                    add(big, f32(1, small_exp, small_man))

    # Overflow and the largest finite value
    add(F32_MAX, f32(0, 103, 0))
    add(F32_MAX, f32(0, 104, 0))
    add(F32_MAX, f32(0, 104, 1))
    add(F32_MAX, F32_MAX)
    add(F32_MAX | SIGN, F32_MAX | SIGN)
    add(f32(0, 254, 0), f32(0, 254, 0))

    # Absent operands pass the other bit for bit, NaN payloads included
    for a in specials + (0x7FA00001, 0xFF800001):
        for b in specials[:6]:
            for a_present, b_present in ((1, 0), (0, 1), (0, 0)):
                add(a, b, a_present, b_present)
    return cases


def random_operand(rng, exp_center):
    pick = rng.random()
    if pick < 0.04:
        exp = rng.choice((0, 0, 1, 254, 255))
    elif pick < 0.2:
        exp = rng.randrange(256)
    else:
        exp = max(0, min(254, exp_center + int(rng.gauss(0, 10))))
    man = rng.getrandbits(23)
    if rng.random() < 0.1:
        man &= rng.choice((0x7F0000, 0x7FFF00, 0x400000, 0x000001))
    return f32(rng.getrandbits(1), exp, man)


def random_cases(rng, count):
    cases = []
    for _ in range(count):
        a = random_operand(rng, 127)
        style = rng.random()
        if style < 0.25:
            # Near cancellation
            offset = rng.choice((0, 1, -1, 2, -2, rng.randrange(-5000, 5000), rng.getrandbits(22)))
            b = ((a + offset) & 0x7FFFFFFF) | ((a ^ SIGN) & SIGN)
        elif style < 0.85:
            b = random_operand(rng, (a >> 23) & 0xFF)
        else:
            b = random_operand(rng, rng.randrange(256))
        a_present, b_present = 1, 1
        if rng.random() < 0.05:
            a_present, b_present = rng.getrandbits(1), rng.getrandbits(1)
        cases.append((a_present, a, b_present, b & 0xFFFFFFFF))
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=200000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    cases = directed_cases() + random_cases(rng, args.count)
    with open(args.out, "w", encoding="ascii") as out:
        for a_present, a, b_present, b in cases:
            present, result = expected(a_present, a, b_present, b)
            out.write(f"{a_present} {a:08x} {b_present} {b:08x} {present} {result:08x}\n")
    print(f"{len(cases)} cases written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
