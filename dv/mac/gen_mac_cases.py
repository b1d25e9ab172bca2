#!/usr/bin/env python3
"""Write fnp_mac stimulus and expected results, one operation a line."""

import argparse
import random
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
F32_INF = 0x7F800000
F32_MAX = 0x7F7FFFFF
BF16_INF = 0x7F80
BF16_ONE = 0x3F80


def bf16_to_f32_bits(values):
    """Exact BF16 to FP32 conversion through ml-dtypes."""
    array = np.asarray(values, dtype=np.uint16).view(ml_dtypes.bfloat16)
    return [int(x) for x in array.astype(np.float32).view(np.uint32)]


def to_float32(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def from_float32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def expected(case, a32, b32):
    """Present bit and sum of one operation, from SoftFloat."""
    a_present, _, b_present, _, c_present, c = case
    if not (a_present and b_present):
        if c_present:
            return 1, c
        return 0, 0
    if c_present:
        result = from_float32(sf.f32_mul_add(to_float32(a32), to_float32(b32), to_float32(c)))
    else:
        result = from_float32(sf.f32_mul(to_float32(a32), to_float32(b32)))
    if is_nan32(result):
        result = CANONICAL_NAN
    return 1, result


def bf16(sign, exp, man):
    return (sign << 15) | ((exp & 0xFF) << 7) | (man & 0x7F)


def f32(sign, exp, man):
    return (sign << 31) | ((exp & 0xFF) << 23) | (man & 0x7FFFFF)


def bf16_from_float(value):
    return int(np.array([value], dtype=ml_dtypes.bfloat16).view(np.uint16)[0])


def f32_from_float(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def rounded_product(a, b):
    """RN(a*b) to FP32, used to build cancelling addends."""
    a32, b32 = bf16_to_f32_bits([a, b])
    return from_float32(sf.f32_mul(to_float32(a32), to_float32(b32)))


def directed_cases():
    cases = []

    def add(a, b, c, a_present=1, b_present=1, c_present=1):
        cases.append((a_present, a & 0xFFFF, b_present, b & 0xFFFF, c_present, c & 0xFFFFFFFF))

    one = BF16_ONE
    minus_one = bf16(1, 127, 0)
    two = bf16(0, 128, 0)
    f_one = 0x3F800000
    f_minus_one = 0xBF800000

    # Plain values
    add(one, one, 0)
    add(one, one, f_one)
    add(two, bf16(0, 127, 0x40), f_one)
    add(bf16(0, 130, 0x55), bf16(1, 120, 0x2A), 0x3C123456)

    # Exact cancellation gives +0, zeros of one sign keep it
    add(one, one, f_minus_one)
    add(minus_one, one, f_one)
    add(bf16(0, 100, 0x35), bf16(0, 90, 0x71), rounded_product(bf16(0, 100, 0x35), bf16(1, 90, 0x71)))
    for a_sign in (0, 1):
        for b_sign in (0, 1):
            for c_sign in (0, 1):
                add(bf16(a_sign, 0, 0), bf16(b_sign, 127, 0), f32(c_sign, 0, 0))
                add(bf16(a_sign, 127, 0), bf16(b_sign, 0, 0), f32(c_sign, 0, 0))
                add(bf16(a_sign, 0, 0), bf16(b_sign, 0, 0), f32(c_sign, 0, 0))
                add(bf16(a_sign, 0, 3), bf16(b_sign, 0, 5), f32(c_sign, 0, 0))
                add(bf16(a_sign, 0, 0), bf16(b_sign, 127, 0), f32(c_sign, 0, 1))

    # Near cancellation, result in the subnormal range or a few bits wide
    for a in (bf16(0, 1, 0x01), bf16(0, 2, 0x7F), bf16(0, 64, 0x11), bf16(0, 127, 0x7F)):
        b = bf16(0, 1, 0x40) if a == bf16(0, 127, 0x7F) else bf16(0, 63, 0x23)
        p = rounded_product(a, b)
        for delta in (-2, -1, 1, 2):
            add(a, b, (p + delta) ^ 0x80000000)

    # Subnormal inputs and products
    add(bf16(0, 0, 0x01), bf16(0, 0, 0x01), 0)
    add(bf16(0, 0, 0x7F), bf16(0, 254, 0x7F), 0)
    add(bf16(0, 0, 0x40), bf16(0, 127, 0), 0)
    add(bf16(0, 0, 0x01), bf16(0, 127, 0), f32(1, 0, 0x10000))
    add(bf16(0, 0, 0x01), bf16(0, 127, 0), f32(1, 0, 0x10001))
    add(bf16(0, 60, 0x12), bf16(0, 40, 0x34), f32(0, 0, 0x3))
    add(bf16(1, 30, 0x12), bf16(0, 70, 0x34), 0)
    add(bf16(0, 0, 0x01), bf16(0, 0, 0x01), f32(0, 0, 1))
    add(bf16(0, 0, 0x01), bf16(0, 0, 0x01), f32(1, 0, 1))
    add(bf16(0, 0, 0x7F), bf16(0, 0, 0x7F), f32(0, 1, 0))

    # Products that underflow to zero or to the smallest subnormal
    for exp_sum in range(96, 132, 2):
        for man in (0, 0x40, 0x7F):
            add(bf16(0, exp_sum // 2, man), bf16(1, exp_sum - exp_sum // 2, 0), 0)
    for man_a, man_b in ((0, 0), (0x40, 0), (0x40, 0x40), (0x01, 0), (0x7F, 0x7F)):
        # a*b near 2^-150, the tie between zero and the smallest subnormal
        add(bf16(0, 52, man_a), bf16(0, 52, man_b), 0)
        add(bf16(0, 52, man_a), bf16(0, 52, man_b), 0, c_present=0)
        add(bf16(1, 52, man_a), bf16(0, 52, man_b), f32(0, 0, 1))
        add(bf16(0, 53, man_a), bf16(0, 52, man_b), f32(0, 0, 2))
    add(bf16(0, 1, 0), bf16(0, 1, 0), 0)
    add(bf16(0, 0, 1), bf16(0, 0, 1), 0, c_present=0)

    # Overflow to Inf and the largest finite values
    add(bf16(0, 254, 0x7F), bf16(0, 254, 0x7F), 0)
    add(bf16(1, 254, 0x7F), bf16(0, 128, 0), 0)
    add(bf16(0, 200, 0), bf16(0, 182, 0), 0)
    add(bf16(0, 200, 0), bf16(0, 181, 0x7F), 0)
    add(one, one, F32_MAX)
    add(bf16(0, 104, 0), one, F32_MAX)
    add(bf16(0, 103, 0), one, F32_MAX)
    add(bf16(0, 103, 1), one, F32_MAX)
    add(bf16(1, 254, 0x7F), one, F32_MAX)
    add(bf16(0, 254, 0x7F), bf16(0, 128, 0x7F), F32_MAX | 0x80000000)

    # Inf and NaN
    nan_payload = 0x7F812345
    for c in (0, f_one, F32_INF, F32_INF | 0x80000000, nan_payload, CANONICAL_NAN | 0x80000000):
        add(BF16_INF, one, c)
        add(BF16_INF | 0x8000, one, c)
        add(BF16_INF, bf16(0, 0, 0), c)
        add(bf16(1, 0, 0), BF16_INF, c)
        add(bf16(0, 255, 0x01), one, c)
        add(one, bf16(1, 255, 0x40), c)
        add(one, one, c)
        add(bf16(0, 0, 0), one, c)
    add(BF16_INF, BF16_INF | 0x8000, F32_INF)
    add(BF16_INF, BF16_INF, F32_INF | 0x80000000)
    add(BF16_INF, one, F32_INF | 0x80000000, c_present=0)
    add(BF16_INF, bf16(0, 0, 0), F32_INF, c_present=0)
    add(bf16(0, 255, 0x35), one, 0, c_present=0)

    # Round-to-even ties at the addend's last place
    for c_man in (0x000000, 0x000001, 0x7FFFFE, 0x7FFFFF, 0x123456):
        c = f32(0, 150, c_man)
        add(bf16(0, 127, 0), bf16(0, 127, 0), c)
        add(bf16(1, 127, 0), bf16(0, 127, 0), c)
        add(bf16(0, 126, 0), bf16(0, 127, 0), c)
        add(bf16(0, 126, 0x40), bf16(0, 127, 0), c)
        add(bf16(0, 125, 0), bf16(0, 127, 0x40), c)
        add(bf16(1, 126, 0), bf16(0, 127, 0), c)
        add(bf16(0, 127, 0x01), bf16(0, 127, 0x01), f32(0, 144, c_man))
    # Product ties when the addend is small
    add(bf16(0, 127, 0x7F), bf16(0, 127, 0x7F), f32(0, 100, 0))
    add(bf16(0, 127, 0x7F), bf16(0, 127, 0x7F), f32(1, 100, 0))
    add(bf16(0, 127, 0x7F), bf16(0, 127, 0x7F), f32(0, 104, 1))

    # Absent operand combinations over a set of awkward values
    a_values = (one, bf16(1, 0, 0), BF16_INF, bf16(0, 255, 0x55), bf16(0, 0, 0x11), bf16(1, 140, 0x22))
    c_values = (0, 0x80000000, f_one, nan_payload, 0xFFBFFFFF, F32_INF, f32(1, 0, 0x123), 0x4B000001)
    for a_present in (0, 1):
        for b_present in (0, 1):
            for c_present in (0, 1):
                for a in a_values:
                    for c in c_values:
                        add(a, bf16(0, 126, 0x31), c, a_present, b_present, c_present)
                        add(bf16(0, 126, 0x31), a, c, a_present, b_present, c_present)
    return cases


def random_exp(rng, center):
    """Exponent drawn near a centre, with extra weight on the edges."""
    pick = rng.random()
    if pick < 0.05:
        return rng.choice((0, 0, 1, 254, 255))
    if pick < 0.25:
        return rng.randrange(256)
    return max(0, min(254, center + int(rng.gauss(0, 12))))


def random_cases(rng, count):
    cases = []
    for _ in range(count):
        a_exp = random_exp(rng, 127)
        b_exp = random_exp(rng, 127)
        a = bf16(rng.getrandbits(1), a_exp, rng.getrandbits(7))
        b = bf16(rng.getrandbits(1), b_exp, rng.getrandbits(7))
        if rng.random() < 0.15:
            a = bf16(a >> 15, a_exp, rng.choice((0, 0x40, 0x7F, 0x01)))
        style = rng.random()
        if style < 0.30:
            # Cancellation and ties around the product
            p = rounded_product(a, b)
            offset = rng.choice((0, 1, -1, 2, -2, rng.randrange(-300, 300), rng.getrandbits(20)))
            c = ((p + offset) & 0x7FFFFFFF) | ((p ^ 0x80000000) & 0x80000000)
            if rng.random() < 0.3:
                c ^= 0x80000000
            if rng.random() < 0.3:
                c = (c & ~0xFF) | rng.choice((0x00, 0x80, 0x7F, 0x81, 0xFF))
        elif style < 0.85:
            # Addend exponent within reach of the product's
            center = a_exp + b_exp - 127
            c_exp = max(0, min(254, center + rng.randrange(-40, 41)))
            c_man = rng.getrandbits(23)
            if rng.random() < 0.1:
                c_man &= 0x7F0000
            c = f32(rng.getrandbits(1), c_exp, c_man)
        else:
            c = f32(rng.getrandbits(1), random_exp(rng, 127), rng.getrandbits(23))
        presence = (1, 1, 1)
        if rng.random() < 0.08:
            presence = (rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(1))
        cases.append((presence[0], a, presence[1], b, presence[2], c & 0xFFFFFFFF))
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=200000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    cases = directed_cases() + random_cases(rng, args.count)
    converted = bf16_to_f32_bits([x for case in cases for x in (case[1], case[3])])

    with open(args.out, "w", encoding="ascii") as out:
        for index, case in enumerate(cases):
            present, result = expected(case, converted[2 * index], converted[2 * index + 1])
            a_present, a, b_present, b, c_present, c = case
            out.write(f"{a_present} {a:04x} {b_present} {b:04x} {c_present} {c:08x} {present} {result:08x}\n")
    print(f"{len(cases)} cases written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
