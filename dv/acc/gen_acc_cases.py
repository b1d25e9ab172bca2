#!/usr/bin/env python3
"""Write fnp_acc update streams and the writebacks the Accumulation rules give for them.

Each update is two lines: its fields (with the cycles since the previous
update) and its reduced lanes as present/value pairs. A draining update is
followed by its expected block (word enables, NaN flag and tag, then the
address of every word, then every word), any other update by a line "N". A
block with no word enabled is not written at all. A line "A n" asks the testbench for an abort with n scratch
updates in flight; scratch rows are never checked afterwards.
"""

import argparse
import random
import sys

import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
BF16_CANONICAL_NAN = 0x7FC0
SIGN = 0x80000000
OVERWRITE, ACCUMULATE, DRAIN_ONLY, NONE = 0, 1, 2, 3
LANES_PER_BANK = 8
TAGS = 8
UPDATE_GAP = 3
ADDRESS_SPACE = 1 << 16


def to_float32(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def from_float(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def fp32_add(a, b):
    result = from_float(sf.f32_add(to_float32(a), to_float32(b)))
    return CANONICAL_NAN if is_nan32(result) else result


def to_bf16(bits):
    if is_nan32(bits):
        return BF16_CANONICAL_NAN
    return from_float(sf.f32_to_bf16(to_float32(bits)))


def f32(sign, exp, man):
    return (sign << 31) | ((exp & 0xFF) << 23) | (man & 0x7FFFFF)


class AccModel:
    """Rows of FP32 lanes, updated and drained as the specification says."""

    def __init__(self, lanes, rows):
        self.lanes = lanes
        self.rows = [[0] * lanes for _ in range(rows)]

    def segment_lanes(self, upd):
        """Reduced lanes the update writes: x of every segment, x below the output lanes."""
        width = self.lanes >> (upd["reduce_log2"] + upd["segments_log2"])
        return [s * width + x for s in range(1 << upd["segments_log2"]) for x in range(upd["out_lanes"])]

    def word_addresses(self, upd):
        """Address of every block word: segment s from drain_addr + s * segment_stride."""
        per_word = 4 if upd["fp32"] else 8
        words = self.lanes // 4
        if upd["segments_log2"] == 0:
            return [(upd["drain_addr"] + k) % ADDRESS_SPACE for k in range(words)]
        width = self.lanes >> (upd["reduce_log2"] + upd["segments_log2"])
        segment_words = max(width // per_word, 1)
        return [(upd["drain_addr"] + (k // segment_words) * upd["segment_stride"] + k % segment_words)
                % ADDRESS_SPACE for k in range(words)]

    def update(self, upd, values):
        row = self.rows[upd["row"]]
        base = LANES_PER_BANK * upd["lane_offset"]
        kept = self.segment_lanes(upd)
        if upd["op"] in (OVERWRITE, ACCUMULATE):
            for y in kept:
                present, value = values[y]
                if not present or base + y >= self.lanes:
                    continue
                row[base + y] = value if upd["op"] == OVERWRITE else fp32_add(row[base + y], value)
        if not upd["drain"]:
            return None
        per_word = 4 if upd["fp32"] else 8
        words = (self.lanes * 32) // 128
        data = [0] * words
        enables = 0
        nan = 0
        # A drain writes the lanes present in the update that triggers it
        for y in kept:
            if not values[y][0]:
                continue
            value = row[base + y]
            nan |= is_nan32(value)
            if upd["fp32"]:
                converted, width = (CANONICAL_NAN if is_nan32(value) else value), 32
            else:
                converted, width = to_bf16(value), 16
            word, position = divmod(y, per_word)
            data[word] |= converted << (width * position)
            enables |= 1 << word
        return {"addr": self.word_addresses(upd), "en": enables, "nan": nan, "tag": upd["tag"],
                "data": data}


class Stream:
    def __init__(self, lanes, rows, seed):
        self.rng = random.Random(seed)
        self.lanes = lanes
        self.model = AccModel(lanes, rows)
        self.check_rows = min(rows // 2, 12)
        self.time = 0
        self.row_time = {}
        self.tag = 0
        self.lines = []
        self.counts = {"updates": 0, "drains": 0, "lasts": 0, "gap3": 0, "gap4": 0,
                       "gap5": 0, "segmented": 0}
        self.lane_log2 = lanes.bit_length() - 1

    def emit(self, upd, values, delay):
        self.time += delay
        previous = self.row_time.get(upd["row"])
        if previous is not None:
            gap = self.time - previous
            assert gap >= UPDATE_GAP, "stream breaks the row gap"
            if gap == 3:
                self.counts["gap3"] += 1
            elif gap == 4:
                self.counts["gap4"] += 1
            elif gap == 5:
                self.counts["gap5"] += 1
        self.row_time[upd["row"]] = self.time
        expected = self.model.update(upd, values)
        self.lines.append(
            f"U {delay} {upd['row']} {upd['op']} {upd['drain']} {upd['fp32']} {upd['drain_addr']:04x} "
            f"{upd['lane_offset']} {upd['out_lanes']} {upd['tag']} {upd['last']} "
            f"{upd['reduce_log2']} {upd['segments_log2']} {upd['segment_stride']:04x}")
        self.lines.append(" ".join(f"{p} {v:08x}" for p, v in values))
        if expected is not None:
            self.lines.append(f"D {expected['en']:x} {expected['nan']} {expected['tag']}")
            self.lines.append(" ".join(f"{a:04x}" for a in expected["addr"]))
            self.lines.append(" ".join(f"{w:032x}" for w in expected["data"]))
            self.counts["drains"] += 1
            if upd["segments_log2"]:
                self.counts["segmented"] += 1
        else:
            self.lines.append("N")
        self.counts["updates"] += 1
        if upd["last"]:
            self.counts["lasts"] += 1
            self.tag = (self.tag + 1) % TAGS

    def value(self, old):
        rng = self.rng
        pick = rng.random()
        if pick < 0.15 and old is not None:
            return (old ^ SIGN) + rng.choice((0, 0, 0, 1, -1)) & 0xFFFFFFFF
        if pick < 0.16:
            return rng.choice((CANONICAL_NAN, 0x7F800001, 0x7F800000, 0xFF800000))
        if pick < 0.26:
            return f32(rng.getrandbits(1), 0, rng.getrandbits(23) >> rng.randrange(23))
        if pick < 0.29:
            return rng.choice((0, SIGN, 0x7F7FFFFF, 0xFF7FFFFF))
        return f32(rng.getrandbits(1), 127 + int(rng.gauss(0, 8)), rng.getrandbits(23))

    def shape(self, fp32):
        """Reduction and segments: g, G, and the lanes of one segment. Segments
        of a draining update are whole words."""
        rng = self.rng
        per_word_log2 = 2 if fp32 else 3
        reduce_log2 = rng.choice((0, 0, rng.randrange(self.lane_log2 + 1)))
        segments_log2 = 0
        room = self.lane_log2 - reduce_log2 - per_word_log2
        if room > 0 and rng.random() < 0.6:
            segments_log2 = rng.randint(1, min(room, 3))
        return reduce_log2, segments_log2, self.lanes >> (reduce_log2 + segments_log2)

    def update_fields(self, row, op, drain):
        rng = self.rng
        fp32 = rng.getrandbits(1)
        reduce_log2, segments_log2, width = self.shape(fp32)
        per_word = 4 if fp32 else 8
        segments = 1 << segments_log2
        if segments_log2:
            out_lanes = per_word * rng.choice((width // per_word, 1, rng.randint(1, width // per_word)))
        else:
            out_lanes = rng.choice((width, rng.randrange(1, width + 1), rng.randrange(1, min(width, 9) + 1)))
        # Lane offsets that keep the last lane written inside the row
        last_offset = (self.lanes - (segments - 1) * width - out_lanes) // LANES_PER_BANK
        lane_offset = rng.choice((0, 0, last_offset, rng.randint(0, last_offset)))
        segment_words = max(width // per_word, 1)
        banks = 32
        stride = rng.choice((segment_words, banks * rng.randint(1, 8), segment_words + rng.randrange(4 * banks),
                             rng.randint(segment_words, 4096)))
        span = (segments - 1) * stride + segment_words
        if segments_log2:
            drain_addr = rng.randrange(ADDRESS_SPACE - span + 1)
        else:
            drain_addr = rng.getrandbits(16)
            stride = rng.getrandbits(16)
        return {"row": row, "op": op, "drain": drain, "fp32": fp32,
                "drain_addr": drain_addr, "lane_offset": lane_offset,
                "out_lanes": out_lanes, "tag": self.tag, "last": 0,
                "reduce_log2": reduce_log2, "segments_log2": segments_log2, "segment_stride": stride}

    def values(self, upd, absent_rate):
        base = LANES_PER_BANK * upd["lane_offset"]
        row = self.model.rows[upd["row"]]
        result = []
        # Lanes past the reduced vector are absent, as the reduction network gives them
        reduced = self.lanes >> upd["reduce_log2"]
        for x in range(self.lanes):
            old = row[base + x] if base + x < self.lanes else None
            present = 0 if x >= reduced or self.rng.random() < absent_rate else 1
            result.append((present, self.value(old)))
        return result

    def initialize(self):
        for row in range(self.check_rows):
            upd = {"row": row, "op": OVERWRITE, "drain": 0, "fp32": 0, "drain_addr": 0, "lane_offset": 0,
                   "out_lanes": self.lanes, "tag": self.tag, "last": 0, "reduce_log2": 0, "segments_log2": 0,
                   "segment_stride": 0}
            values = [(1, self.value(None)) for _ in range(self.lanes)]
            self.emit(upd, values, 1)

    def random_update(self):
        rng = self.rng
        # Prefer a row that is exactly at the gap, so forwarding is used
        candidates = [row for row, when in self.row_time.items()
                      if row < self.check_rows and self.time + 1 - when in (3, 4, 5)]
        if candidates and rng.random() < 0.6:
            row = rng.choice(candidates)
        else:
            row = rng.randrange(self.check_rows)
        delay = 1 if rng.random() < 0.8 else rng.randrange(1, 6)
        previous = self.row_time.get(row)
        if previous is not None and self.time + delay - previous < UPDATE_GAP:
            delay = previous + UPDATE_GAP - self.time
        op = rng.choices((OVERWRITE, ACCUMULATE, DRAIN_ONLY, NONE), (25, 55, 15, 5))[0]
        drain = 1 if op == DRAIN_ONLY and rng.random() < 0.9 else int(rng.random() < 0.3)
        upd = self.update_fields(row, op, drain)
        upd["last"] = int(rng.random() < 0.06)
        absent_rate = rng.choice((0.0, 0.0, 0.2, 0.7, 1.0))
        self.emit(upd, self.values(upd, absent_rate), delay)

    def final_drains(self):
        for row in range(self.check_rows):
            upd = {"row": row, "op": DRAIN_ONLY, "drain": 1, "fp32": 1, "drain_addr": 0x100 * row,
                   "lane_offset": 0, "out_lanes": self.lanes, "tag": self.tag, "last": int(row == self.check_rows - 1),
                   "reduce_log2": 0, "segments_log2": 0, "segment_stride": 0}
            delay = 1
            previous = self.row_time.get(row)
            if previous is not None and self.time + delay - previous < UPDATE_GAP:
                delay = previous + UPDATE_GAP - self.time
            self.emit(upd, [(1, 0)] * self.lanes, delay)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, default=16)
    parser.add_argument("--rows", type=int, default=32)
    parser.add_argument("--count", type=int, default=3000)
    parser.add_argument("--aborts", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    stream = Stream(args.lanes, args.rows, args.seed)
    stream.initialize()
    abort_at = sorted(stream.rng.sample(range(100, args.count), args.aborts)) if args.aborts else []
    for index in range(args.count):
        if abort_at and index == abort_at[0]:
            abort_at.pop(0)
            stream.lines.append(f"A {stream.rng.randrange(5, 40)}")
            # The testbench waits for quiet, so every row is far past its gap
            stream.row_time = {}
        stream.random_update()
    stream.final_drains()
    with open(args.out, "w", encoding="ascii") as out:
        out.write("\n".join(stream.lines) + "\n")
    counts = stream.counts
    print(f"{counts['updates']} updates ({counts['drains']} drains, {counts['segmented']} of them in segments, "
          f"{counts['lasts']} last, {counts['gap3']} at gap 3, {counts['gap4']} at gap 4, "
          f"{counts['gap5']} at gap 5) written to {args.out}")
    # Gaps 3, 4 and 5 each take the old row from a different forward
    if any(counts[name] == 0 for name in ("gap3", "gap4", "gap5")):
        print("error: a stream without updates at every forwarded gap", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
