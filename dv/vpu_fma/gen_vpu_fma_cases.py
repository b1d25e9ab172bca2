#!/usr/bin/env python3
"""Write fnp_vpu_fma stimulus and SoftFloat results, one a * b + c a line."""

import argparse
import random
import sys

import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
F32_INF = 0x7F800000
F32_MAX = 0x7F7FFFFF
MIN_NORMAL = 0x00800000
MAX_SUBNORMAL = 0x007FFFFF
SIGN = 0x80000000
ONE = 0x3F800000
NEG_ZERO = SIGN


def to_float32(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def from_float32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def canonical(bits):
    return CANONICAL_NAN if is_nan32(bits) else bits


def fma(a, b, c):
    return canonical(from_float32(sf.f32_mul_add(to_float32(a), to_float32(b), to_float32(c))))


def mul(a, b):
    return canonical(from_float32(sf.f32_mul(to_float32(a), to_float32(b))))


def add(a, b):
    return canonical(from_float32(sf.f32_add(to_float32(a), to_float32(b))))


def f32(sign, exp, man):
    return (sign << 31) | ((exp & 0xFF) << 23) | (man & 0x7FFFFF)


class Cases:
    """Operand triples with their expected results."""

    def __init__(self):
        self.rows = []

    def fma(self, a, b, c):
        a, b, c = a & 0xFFFFFFFF, b & 0xFFFFFFFF, c & 0xFFFFFFFF
        self.rows.append((a, b, c, fma(a, b, c)))

    def both_orders(self, a, b, c):
        self.fma(a, b, c)
        self.fma(b, a, c)

    # The vector unit's add is a * 1.0 + c and its multiply a * b + (-0)
    def add(self, a, c):
        a, c = a & 0xFFFFFFFF, c & 0xFFFFFFFF
        expected = add(a, c)
        self.rows.append((a, ONE, c, expected))
        self.rows.append((ONE, a, c, expected))

    def mul(self, a, b):
        a, b = a & 0xFFFFFFFF, b & 0xFFFFFFFF
        self.rows.append((a, b, NEG_ZERO, mul(a, b)))


def random_operand(rng, exp_center=127, spread=12):
    pick = rng.random()
    if pick < 0.05:
        exp = rng.choice((0, 0, 1, 2, 253, 254, 255))
    elif pick < 0.25:
        exp = rng.randrange(256)
    else:
        exp = max(0, min(254, exp_center + int(rng.gauss(0, spread))))
    man = rng.getrandbits(23)
    if rng.random() < 0.1:
        man &= rng.choice((0x7F0000, 0x7FFF00, 0x400000, 0x000001, 0x7FFFFF))
    elif rng.random() < 0.05:
        man |= rng.choice((0x7FFFFF, 0x7FFF00, 0x0000FF))
    return f32(rng.getrandbits(1), exp, man)


def finite_operand(rng, exp_low, exp_high):
    return f32(rng.getrandbits(1), rng.randint(exp_low, exp_high), rng.getrandbits(23))


def special_cases(cases):
    specials = (0, SIGN, ONE, ONE | SIGN, 0x40000000, 0x3F000000 | SIGN, F32_INF, F32_INF | SIGN,
                CANONICAL_NAN, 0xFFC00000, 0x7F800001, 0xFFA12345, 0x7FFFFFFF, F32_MAX,
                F32_MAX | SIGN, 1, 1 | SIGN, MAX_SUBNORMAL, 0x00400000 | SIGN, MIN_NORMAL,
                MIN_NORMAL | SIGN, 0x1F800000, 0x5F800000 | SIGN, 0x3FC00001)
    for a in specials:
        for b in specials:
            for c in specials:
                cases.fma(a, b, c)


def zero_cases(cases):
    # Exact zeros of every sign combination, and products that are zero
    for a in (0, SIGN, ONE, ONE | SIGN, 1, 1 | SIGN):
        for b in (0, SIGN, ONE, ONE | SIGN, MAX_SUBNORMAL, F32_MAX | SIGN):
            for c in (0, SIGN):
                cases.both_orders(a, b, c)

    # x + (-x) and a * b - RN(a * b) when the product is exact
    for value in (ONE, 1, MAX_SUBNORMAL, 0x12345678, F32_MAX, MIN_NORMAL, 0xC0490FDB):
        cases.add(value, value ^ SIGN)
        cases.fma(value, ONE, value ^ SIGN)
        cases.fma(ONE | SIGN, value, value)
        cases.fma(0x40000000, value, mul(0x40000000, value) ^ SIGN)


def cancellation_cases(cases, rng, count):
    for _ in range(count):
        a = random_operand(rng, rng.randrange(40, 215), 10)
        b = random_operand(rng, 254 - ((a >> 23) & 0xFF), 8)
        product = mul(a, b)
        if is_nan32(product) or (product & 0x7F800000) == F32_INF:
            continue
        style = rng.random()
        if style < 0.4:
            # c = -RN(a * b) leaves the product's rounding error
            c = product ^ SIGN
        elif style < 0.8:
            offset = rng.choice((1, -1, 2, -2, 3, rng.randrange(-64, 64), rng.randrange(-4096, 4096)))
            c = ((product + offset) & 0x7FFFFFFF) | ((product ^ SIGN) & SIGN)
        else:
            c = (product ^ SIGN) & ~rng.getrandbits(rng.randrange(1, 24))
        cases.fma(a, b, c)


def exponent_gap_cases(cases, rng, count):
    for _ in range(count):
        a = random_operand(rng, 127, 20)
        b = random_operand(rng, 127, 20)
        prod_exp = ((a >> 23) & 0xFF) + ((b >> 23) & 0xFF) - 127
        gap = rng.choice((rng.randrange(20, 30), rng.randrange(24, 80), rng.randrange(60, 300)))
        if rng.random() < 0.5:
            c_exp = prod_exp + gap
        else:
            c_exp = prod_exp - gap
        c_exp = max(0, min(254, c_exp))
        c = f32(rng.getrandbits(1), c_exp, rng.getrandbits(23))
        if rng.random() < 0.2:
            c &= ~0x7FFFFF
        cases.fma(a, b, c)


def rounding_cases(cases, rng):
    # Results that round up to the next binade, ties at every distance
    for exp in (24, 30, 60, 100, 127, 200, 253, 254):
        top = f32(0, exp, 0x7FFFFF)
        for shift in range(0, 52):
            small_exp = exp - 24 - shift
            for sign in (0, 1):
                for man in (0, 1, 0x400000, 0x7FFFFF):
                    if 0 < small_exp < 255:
                        cases.fma(f32(sign, small_exp, man), ONE, top)
                        cases.fma(f32(sign, small_exp, man), 0x3F000000, top)
                        cases.fma(f32(sign, small_exp, man), 0x3FFFFFFF, top | SIGN)

    # Overflow to infinity and the largest finite value
    half_ulp_max = f32(0, 103, 0)
    for c in (F32_MAX, F32_MAX | SIGN):
        for b in (half_ulp_max, f32(0, 103, 1), f32(0, 102, 0x7FFFFF), f32(0, 104, 0), ONE, F32_MAX):
            cases.both_orders(ONE, b, c)
            cases.both_orders(ONE | SIGN, b, c)
    for a in (0x5F800000, 0x5F7FFFFF, 0x5F800001, 0x7F000000, 0x7E800000):
        for b in (0x5F800000, 0x5F7FFFFF, 0x40000000, 0x3FFFFFFF, 0x3F800001):
            for c in (0, SIGN, F32_MAX, F32_MAX | SIGN, 0x7F000000 | SIGN, 0x73800000):
                cases.both_orders(a, b, c)
    for _ in range(3000):
        a = finite_operand(rng, 180, 254)
        b_exp = min(254, 254 + 127 - ((a >> 23) & 0xFF))
        b = finite_operand(rng, b_exp - 1, b_exp)
        cases.fma(a, b, random_operand(rng, 254, 2))


def subnormal_cases(cases, rng, count):
    for _ in range(count):
        style = rng.random()
        if style < 0.3:
            # Product underflows, c subnormal
            a = finite_operand(rng, 1, 127)
            b = finite_operand(rng, max(0, 100 - ((a >> 23) & 0xFF)), max(1, 130 - ((a >> 23) & 0xFF)))
            c = f32(rng.getrandbits(1), 0, rng.getrandbits(23))
        elif style < 0.55:
            # Subnormal factor, result near the subnormal range
            a = f32(rng.getrandbits(1), 0, rng.getrandbits(rng.randrange(1, 24)))
            b = finite_operand(rng, 100, 254)
            c = random_operand(rng, rng.choice((0, 1, 10, 40)), 8)
        elif style < 0.75:
            # Result subnormal by cancellation near 2^-125
            a = finite_operand(rng, 1, 254)
            b_exp = max(1, min(254, 129 - ((a >> 23) & 0xFF) + rng.randrange(-1, 3)))
            b = f32(rng.getrandbits(1), b_exp, rng.getrandbits(23))
            product = mul(a, b)
            offset = rng.choice((0, 1, -1, rng.randrange(-300, 300)))
            c = ((product + offset) & 0x7FFFFFFF) | ((product ^ SIGN) & SIGN)
        else:
            # Subnormal in any operand
            operands = [random_operand(rng, 127, 40) for _ in range(3)]
            for index in rng.sample(range(3), rng.randrange(1, 4)):
                operands[index] = f32(rng.getrandbits(1), 0, rng.getrandbits(23))
            a, b, c = operands
        cases.fma(a, b, c)

    # Products around the smallest normal (2^-105 times 2^-27 to 2^-22) and
    # the smallest subnormal (2^-122 times the same)
    for man in (0, 1, 0x400000, 0x7FFFFF):
        for exp in range(100, 106):
            for c in (0, SIGN, 1, 1 | SIGN, 2, MAX_SUBNORMAL, MIN_NORMAL | SIGN):
                cases.both_orders(f32(0, exp, man), 0x0B000000, c)
                cases.both_orders(f32(1, exp, man), 0x02800000, c)


def low_product_cases(cases, rng, count):
    # A subnormal factor leaves the product's leading one low, and an addend a
    # few binades below it then rounds at the last bits the sum keeps
    for _ in range(count):
        top = rng.randrange(23)
        a = f32(rng.getrandbits(1), 0, (1 << top) | rng.getrandbits(top) if top else 1)
        b = finite_operand(rng, 150, 254)
        if rng.random() < 0.3:
            b &= ~rng.getrandbits(23)
        product = mul(a, b)
        prod_exp = (product >> 23) & 0xFF
        c_exp = prod_exp - rng.randrange(1, 40)
        if c_exp < 1:
            continue
        c = f32(rng.getrandbits(1), c_exp, rng.getrandbits(23))
        cases.fma(a, b, c)
        cases.fma(b, a, c)


def use_cases(cases, rng, count):
    for _ in range(count):
        a = random_operand(rng)
        if rng.random() < 0.3:
            c = ((a + rng.randrange(-3, 4)) & 0x7FFFFFFF) | ((a ^ SIGN) & SIGN)
        else:
            c = random_operand(rng, (a >> 23) & 0xFF, 16)
        cases.add(a, c)
        cases.mul(random_operand(rng), random_operand(rng, rng.randrange(0, 256), 30))
    for a in (0, SIGN, 1, 1 | SIGN, ONE, F32_MAX, F32_INF, CANONICAL_NAN, 0x7F800001):
        for b in (0, SIGN, 1, ONE | SIGN, F32_MAX, F32_INF | SIGN, 0xFF800001, 0x00400000):
            cases.add(a, b)
            cases.mul(a, b)


def random_cases(cases, rng, count):
    for _ in range(count):
        style = rng.random()
        if style < 0.1:
            a, b, c = rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32)
        elif style < 0.6:
            a = random_operand(rng)
            b = random_operand(rng)
            prod_exp = max(0, min(254, ((a >> 23) & 0xFF) + ((b >> 23) & 0xFF) - 127))
            c = random_operand(rng, prod_exp, 14)
        else:
            a = random_operand(rng, rng.randrange(256), 20)
            b = random_operand(rng, rng.randrange(256), 20)
            c = random_operand(rng, rng.randrange(256), 20)
        cases.fma(a, b, c)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=300000, help="random cases after the directed ones")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    cases = Cases()
    special_cases(cases)
    zero_cases(cases)
    rounding_cases(cases, rng)
    cancellation_cases(cases, rng, 30000)
    exponent_gap_cases(cases, rng, 20000)
    subnormal_cases(cases, rng, 30000)
    low_product_cases(cases, rng, 15000)
    use_cases(cases, rng, 10000)
    random_cases(cases, rng, args.count)

    with open(args.out, "w", encoding="ascii") as out:
        out.write(f"cases {len(cases.rows)}\n")
        for a, b, c, result in cases.rows:
            out.write(f"{a:08x} {b:08x} {c:08x} {result:08x}\n")
    print(f"{len(cases.rows)} cases written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
