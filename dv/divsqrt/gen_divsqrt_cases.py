#!/usr/bin/env python3
"""Write fnp_vpu_divsqrt stimulus and SoftFloat results, one operation a line after the count."""

import argparse
import random
import sys

import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
F32_INF = 0x7F800000
F32_MAX = 0x7F7FFFFF
MIN_NORMAL = 0x00800000
SIGN = 0x80000000
ONE = 0x3F800000
MAN_MASK = 0x7FFFFF

DIV = 0
SQRT = 1


def to_float32(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def from_float32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & MAN_MASK) != 0


def f32(sign, exp, man):
    return (sign << 31) | ((exp & 0xFF) << 23) | (man & MAN_MASK)


def canonical(bits):
    return CANONICAL_NAN if is_nan32(bits) else bits


def reference(op, a, b):
    """RN-even result with the project's NaN rule, and whether it was exact."""
    sf.set_exception_flags(0)
    if op == SQRT:
        result = from_float32(sf.f32_sqrt(to_float32(a)))
    else:
        result = from_float32(sf.f32_div(to_float32(a), to_float32(b)))
    inexact = bool(sf.get_exception_flags() & sf.ExceptionFlag.INEXACT)
    return canonical(result), not inexact


def rounded_up(op, a, b):
    """Whether round-to-nearest-even gave a larger magnitude than truncation."""
    nearest, _ = reference(op, a, b)
    sf.set_rounding_mode(sf.RoundingMode.MIN_MAG)
    try:
        truncated, _ = reference(op, a, b)
    finally:
        sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return (nearest & ~SIGN) > (truncated & ~SIGN)


def fp32_mul(a, b):
    return from_float32(sf.f32_mul(to_float32(a), to_float32(b)))


def is_power_of_two(bits):
    exp = (bits >> 23) & 0xFF
    man = bits & MAN_MASK
    if exp == 0:
        return man != 0 and man & (man - 1) == 0
    return exp != 0xFF and man == 0


def directed_cases(rng):
    cases = []

    def div(a, b):
        cases.append((DIV, a & 0xFFFFFFFF, b & 0xFFFFFFFF))

    def sqrt(a, b=None):
        cases.append((SQRT, a & 0xFFFFFFFF, rng.getrandbits(32) if b is None else b))

    # Every pair of special and boundary values, both operations
    quiet_nans = (CANONICAL_NAN, 0x7FC12345, 0xFFC00000, 0xFFFFFFFF)
    signalling_nans = (0x7F800001, 0x7FA00000, 0xFF800001, 0xFFBFFFFF)
    boundary = (0, SIGN, ONE, ONE | SIGN, F32_INF, F32_INF | SIGN, F32_MAX, F32_MAX | SIGN, 1,
                1 | SIGN, 0x007FFFFF, 0x807FFFFF, MIN_NORMAL, MIN_NORMAL | SIGN, 0x00400000,
                0x40000000, 0x3F000000, 0x3FFFFFFF, 0x3F7FFFFF, 0x40490FDB, 0xC0490FDB,
                0x00000003, 0x00ABCDEF, 0x7F000000, 0x01000000)
    values = boundary + quiet_nans + signalling_nans
    for a in values:
        for b in values:
            div(a, b)
        sqrt(a)
        sqrt(a, 0)
        sqrt(a, CANONICAL_NAN)

    # Square root of every exponent, with plain, full and random mantissas
    for exp in range(256):
        for man in (0, 1, MAN_MASK, 0x400000, rng.getrandbits(23), rng.getrandbits(23)):
            for sign in (0, 1):
                sqrt(f32(sign, exp, man))

    # Subnormal radicands of every length
    for width in range(1, 24):
        sqrt((1 << (width - 1)) | rng.getrandbits(width - 1))
        sqrt((1 << width) - 1)

    # Exact quotients and roots: short significands whose products are exact
    for _ in range(2000):
        short_q = f32(rng.getrandbits(1), rng.randrange(90, 165), rng.getrandbits(11) << 12)
        short_b = f32(rng.getrandbits(1), rng.randrange(90, 165), rng.getrandbits(11) << 12)
        div(fp32_mul(short_q, short_b), short_b)
        root = f32(0, rng.randrange(1, 254), rng.getrandbits(11) << 12)
        square = fp32_mul(root, root)
        if 0 < square < F32_INF:
            sqrt(square)
    for k in range(1, 256):
        div(f32(0, k, 0), ONE)
        div(ONE, f32(0, k, 0))

    # Subnormal dividends and divisors against every exponent
    for exp in range(0, 255, 3):
        for _ in range(4):
            sub = rng.getrandbits(23) >> rng.randrange(23)
            other = f32(rng.getrandbits(1), exp, rng.getrandbits(23))
            div(sub | (rng.getrandbits(1) << 31), other)
            div(other, sub | (rng.getrandbits(1) << 31))

    # Results near and below the smallest normal, including ties at every
    # subnormal shift and carries up to a power of two
    for shift in range(0, 28):
        for man in (MAN_MASK, 0x7FFFFE, 0x400001, 0x000001, 0x555555, rng.getrandbits(23)):
            for low_exp in (1, 2, 3):
                a = f32(rng.getrandbits(1), low_exp, man)
                b = f32(0, 127 + shift, 0)
                div(a, b)
                div(a, b | 1)
                div(a, b | 0x7FFFFF)
                div(f32(0, low_exp + 24, man), f32(0, 127 + 24 + shift, rng.getrandbits(3)))

    # Overflow, and quotients that round up to the largest exponent or to infinity
    for _ in range(400):
        big = f32(rng.getrandbits(1), rng.randrange(200, 255), rng.getrandbits(23))
        small = f32(rng.getrandbits(1), rng.randrange(0, 60), rng.getrandbits(23))
        div(big, small)
        div(small, big)
    for man in (MAN_MASK, 0x7FFFFE, 0x7FFFF0, 0):
        for b in (0x3F7FFFFF, 0x3F7FFFFE, 0x3F800001, 0x3F000000, 0x3F000001, 0x3EFFFFFF):
            div(f32(0, 254, man), b)
            div(f32(1, 253, man), b)

    # Quotients near 1 and 2, where the recurrence takes its longest runs of
    # one digit value
    for _ in range(500):
        man = rng.getrandbits(23)
        delta = rng.choice((1, -1, 2, -2, 3, rng.randrange(-64, 64)))
        div(f32(0, 127, man + delta), f32(0, 127, man))
        div(f32(0, 127, man), f32(0, 126, man + delta))
        div(f32(1, 100, man + delta), f32(0, 99, man))

    cases.extend(power_of_two_roundings(rng, 300))
    return cases


def power_of_two_roundings(rng, count):
    """Divisions that round up to a power of two, normal or subnormal."""
    found = []
    tries = 0
    while len(found) < count and tries < 200 * count:
        tries += 1
        shift = rng.randrange(1, 26)
        man = (MAN_MASK >> rng.randrange(0, 3)) << rng.randrange(0, 2)
        a = f32(rng.getrandbits(1), rng.randrange(1, 30), man)
        b = f32(rng.getrandbits(1), 127 + shift, rng.choice((0, 0, 1, 2, rng.getrandbits(4))))
        result, _ = reference(DIV, a, b)
        if is_power_of_two(result & ~SIGN) and rounded_up(DIV, a, b):
            found.append((DIV, a, b))
    if len(found) < count:
        raise SystemExit(f"found only {len(found)} divisions that round up to a power of two")
    return found


def random_operand(rng, exp_center):
    pick = rng.random()
    if pick < 0.05:
        exp = rng.choice((0, 0, 1, 254, 255))
    elif pick < 0.25:
        exp = rng.randrange(256)
    else:
        exp = max(0, min(255, exp_center + int(rng.gauss(0, 12))))
    man = rng.getrandbits(23)
    if exp == 0 and rng.random() < 0.5:
        man >>= rng.randrange(23)
    style = rng.random()
    if style < 0.05:
        man &= rng.choice((0x7F0000, 0x7FFF00, 0x400000, 0x000001, 0x7FF000))
    elif style < 0.1:
        man |= rng.choice((0x7FFFF0, 0x00FFFF, 0x7FFFFF))
    return f32(rng.getrandbits(1), exp, man)


def random_cases(rng, count):
    cases = []
    for _ in range(count):
        if rng.random() < 0.4:
            a = random_operand(rng, 127)
            if rng.random() < 0.9:
                a &= ~SIGN
            cases.append((SQRT, a, rng.getrandbits(32)))
        else:
            a = random_operand(rng, 127)
            b = random_operand(rng, rng.choice((127, (a >> 23) & 0xFF, rng.randrange(256))))
            cases.append((DIV, a, b))
    return cases


def write_sqrt_sweep(out):
    """Every positive subnormal, and every mantissa under an even and an odd exponent."""
    radicands = [range(1, 1 << 23), range(127 << 23, 129 << 23)]
    count = sum(len(block) for block in radicands)
    out.write(f"cases {count}\n")
    for block in radicands:
        for a in block:
            result, _ = reference(SQRT, a, 0)
            out.write(f"1 {a:08x} {a ^ 0xFFFFFFFF:08x} {result:08x}\n")
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=500000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sqrt-sweep", action="store_true",
                        help="write the exhaustive square-root sweep instead")
    args = parser.parse_args()

    if args.sqrt_sweep:
        with open(args.out, "w", encoding="ascii") as out:
            count = write_sqrt_sweep(out)
        print(f"{count} cases written to {args.out}")
        return 0

    rng = random.Random(args.seed)
    cases = directed_cases(rng) + random_cases(rng, args.count)
    with open(args.out, "w", encoding="ascii") as out:
        out.write(f"cases {len(cases)}\n")
        for op, a, b in cases:
            result, _ = reference(op, a, b)
            out.write(f"{op} {a:08x} {b:08x} {result:08x}\n")
    print(f"{len(cases)} cases written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
