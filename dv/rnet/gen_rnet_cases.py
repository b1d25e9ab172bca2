#!/usr/bin/env python3
"""Write fnp_rnet stimulus and expected reductions from the Reduction rules.

Each record is a line ``reduce g p pair second`` followed by the input lanes
and the expected result lanes as ``present value`` pairs, or a line ``abort``.
The first half of a pair has no result, and its expected line is all absent.
"""

import argparse
import random
import sys

import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
SIGN = 0x80000000
ABSENT = (0, 0)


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
    return ABSENT


def member(lanes_log2, pos, group_log2, out_lane, r):
    """Lane (r, h, l) of the group that reduces into output lane h * 2^p + l."""
    low = out_lane & ((1 << pos) - 1)
    high = out_lane >> pos
    return (high << (pos + group_log2)) | (r << pos) | low


def reduce(lanes, pos, group_log2):
    """Sum of each group, the highest bit of r folded first, lower plus upper."""
    lanes_log2 = len(lanes).bit_length() - 1
    out = [ABSENT] * len(lanes)
    for out_lane in range(len(lanes) >> group_log2):
        terms = [lanes[member(lanes_log2, pos, group_log2, out_lane, r)] for r in range(1 << group_log2)]
        while len(terms) > 1:
            half = len(terms) // 2
            terms = [add(terms[i], terms[i + half]) for i in range(half)]
        out[out_lane] = terms[0]
    return out


def legal_groups(lanes_log2):
    """Every (p, g) the sequencer lets through; g = 0 comes with p = 2 or 0."""
    groups = [(2, 0), (0, 0)]
    for group_log2 in range(1, lanes_log2 + 1):
        for pos in sorted({0, 2, lanes_log2 - group_log2}):
            if pos + group_log2 <= lanes_log2:
                groups.append((pos, group_log2))
    return groups


def f32(sign, exp, man):
    return (sign << 31) | ((exp & 0xFF) << 23) | (man & 0x7FFFFF)


def subnormal(rng):
    return f32(rng.getrandbits(1), 0, max(1, rng.getrandbits(23) >> rng.randrange(23)))


def random_value(rng, center):
    pick = rng.random()
    if pick < 0.03:
        return rng.choice((CANONICAL_NAN, 0x7F800001, 0xFFC00123, 0x7F800000, 0xFF800000))
    if pick < 0.12:
        return subnormal(rng)
    if pick < 0.16:
        return rng.choice((0, SIGN))
    return f32(rng.getrandbits(1), max(1, min(254, center + int(rng.gauss(0, 6)))), rng.getrandbits(23))


def random_vector(rng, lanes, pos, group_log2):
    """Partial sums with cancelling members, NaN, subnormals and absent lanes inside groups."""
    lanes_log2 = lanes.bit_length() - 1
    size = 1 << group_log2
    outputs = lanes >> group_log2
    center = rng.choice((127, 127, 20, 3, 240))
    values = [random_value(rng, center) for _ in range(lanes)]
    present = [1] * lanes
    style = rng.random()
    if style < 0.4 and size > 1:
        # Exact and near cancellation between members of one group
        for _ in range(max(1, lanes // 4)):
            out_lane = rng.randrange(outputs)
            r0, r1 = rng.sample(range(size), 2)
            a = member(lanes_log2, pos, group_log2, out_lane, r0)
            b = member(lanes_log2, pos, group_log2, out_lane, r1)
            values[b] = (values[a] ^ SIGN) + rng.choice((0, 0, 1, -1)) & 0xFFFFFFFF
    elif style < 0.55 and size > 1:
        # A NaN and a subnormal in one group
        out_lane = rng.randrange(outputs)
        r0, r1 = rng.sample(range(size), 2)
        values[member(lanes_log2, pos, group_log2, out_lane, r0)] = rng.choice((CANONICAL_NAN, 0xFF812345))
        values[member(lanes_log2, pos, group_log2, out_lane, r1)] = subnormal(rng)
    elif style < 0.65 and size > 1:
        # Subnormals only in one group, so sums stay near the bottom of the range
        out_lane = rng.randrange(outputs)
        for r in range(size):
            values[member(lanes_log2, pos, group_log2, out_lane, r)] = subnormal(rng)
    absent_rate = rng.choice((0.0, 0.1, 0.5, 0.95))
    for lane in range(lanes):
        if rng.random() < absent_rate:
            present[lane] = 0
    if rng.random() < 0.3:
        # A whole group absent
        out_lane = rng.randrange(outputs)
        for r in range(size):
            present[member(lanes_log2, pos, group_log2, out_lane, r)] = 0
    if rng.random() < 0.1:
        # One present lane in the vector
        keep = rng.randrange(lanes)
        present = [1 if lane == keep else 0 for lane in range(lanes)]
    return list(zip(present, values))


def lane_line(lanes):
    return " ".join(f"{p} {v:08x}" for p, v in lanes)


class Writer:
    def __init__(self, out, lanes):
        self.out = out
        self.lanes = lanes
        self.held = None
        self.results = 0
        self.pairs = 0

    def reduce(self, vector, pos, group_log2, pair=0, second=0):
        reduced = reduce(vector, pos, group_log2)
        expected = reduced
        if pair and not second:
            self.held = reduced
            expected = [ABSENT] * self.lanes
        elif pair and second:
            if self.held is not None:
                expected = [add(earlier, later) for earlier, later in zip(self.held, reduced)]
                self.pairs += 1
            self.held = None
        if not (pair and not second):
            self.results += 1
        self.out.write(f"reduce {group_log2} {pos} {pair} {second}\n")
        self.out.write(lane_line(vector) + "\n")
        self.out.write(lane_line(expected) + "\n")

    def abort(self):
        self.held = None
        self.out.write("abort\n")


def write_pair(rng, writer, groups, lanes):
    """Two halves with unpaired updates between them, and now and then an abort."""
    pos, group_log2 = rng.choice([group for group in groups if group[1] >= 1])
    first = random_vector(rng, lanes, pos, group_log2)
    writer.reduce(first, pos, group_log2, pair=1)
    for _ in range(rng.choice((0, 0, 0, 1, 2, 3))):
        other_pos, other_log2 = rng.choice(groups)
        writer.reduce(random_vector(rng, lanes, other_pos, other_log2), other_pos, other_log2)
    if rng.random() < 0.08:
        writer.abort()
    second = random_vector(rng, lanes, pos, group_log2)
    if rng.random() < 0.15:
        # The later half cancels the earlier one
        second = [(p, v ^ SIGN) for p, v in first]
    writer.reduce(second, pos, group_log2, pair=1, second=1)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, default=128)
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lanes_log2 = args.lanes.bit_length() - 1
    groups = legal_groups(lanes_log2)
    with open(args.out, "w", encoding="ascii") as out:
        writer = Writer(out, args.lanes)
        # Every legal group once, then a random mix with pairs
        for pos, group_log2 in groups:
            writer.reduce(random_vector(rng, args.lanes, pos, group_log2), pos, group_log2)
        while writer.results < args.count:
            pick = rng.random()
            if pick < 0.25:
                write_pair(rng, writer, groups, args.lanes)
            elif pick < 0.26:
                writer.abort()
            else:
                pos, group_log2 = rng.choice(groups)
                writer.reduce(random_vector(rng, args.lanes, pos, group_log2), pos, group_log2)
    print(f"{writer.results} reductions of {args.lanes} lanes, {writer.pairs} of them pairs, written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
