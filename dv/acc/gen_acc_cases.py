#!/usr/bin/env python3
"""Write fnp_acc update streams and the writebacks the Accumulation rules give for them.

Each update is two lines: its fields (with the cycles since the previous
update) and its reduced lanes as present/value pairs. A draining update is
followed by its expected block (address, word enables, NaN flag and tag, then
every word), any other update by a line "N". A block with no word enabled is
not written at all. A line "A n" asks the testbench for an abort with n scratch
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

    def update(self, upd, values):
        row = self.rows[upd["row"]]
        base = LANES_PER_BANK * upd["lane_offset"]
        if upd["op"] in (OVERWRITE, ACCUMULATE):
            for x in range(upd["out_lanes"]):
                present, value = values[x]
                if not present or base + x >= self.lanes:
                    continue
                row[base + x] = value if upd["op"] == OVERWRITE else fp32_add(row[base + x], value)
        if not upd["drain"]:
            return None
        per_word = 4 if upd["fp32"] else 8
        words = (self.lanes * 32) // 128
        data = [0] * words
        enables = 0
        nan = 0
        # A drain writes the lanes present in the update that triggers it
        for x in range(upd["out_lanes"]):
            if not values[x][0]:
                continue
            value = row[base + x]
            nan |= is_nan32(value)
            if upd["fp32"]:
                converted, width = (CANONICAL_NAN if is_nan32(value) else value), 32
            else:
                converted, width = to_bf16(value), 16
            word, position = divmod(x, per_word)
            data[word] |= converted << (width * position)
            enables |= 1 << word
        return {"addr": upd["drain_addr"], "en": enables, "nan": nan, "tag": upd["tag"], "data": data}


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
        self.counts = {"updates": 0, "drains": 0, "lasts": 0, "gap3": 0, "gap4": 0}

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
        self.row_time[upd["row"]] = self.time
        expected = self.model.update(upd, values)
        self.lines.append(
            f"U {delay} {upd['row']} {upd['op']} {upd['drain']} {upd['fp32']} {upd['drain_addr']:04x} "
            f"{upd['lane_offset']} {upd['out_lanes']} {upd['tag']} {upd['last']}")
        self.lines.append(" ".join(f"{p} {v:08x}" for p, v in values))
        if expected is not None:
            self.lines.append(f"D {expected['addr']:04x} {expected['en']:x} {expected['nan']} {expected['tag']}")
            self.lines.append(" ".join(f"{w:032x}" for w in expected["data"]))
            self.counts["drains"] += 1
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

    def update_fields(self, row, op, drain):
        rng = self.rng
        banks = self.lanes // LANES_PER_BANK
        lane_offset = rng.choice((0, 0, rng.randrange(banks)))
        room = self.lanes - LANES_PER_BANK * lane_offset
        out_lanes = rng.choice((room, rng.randrange(1, room + 1), rng.randrange(1, min(room, 9) + 1)))
        return {"row": row, "op": op, "drain": drain, "fp32": rng.getrandbits(1),
                "drain_addr": rng.getrandbits(16), "lane_offset": lane_offset,
                "out_lanes": out_lanes, "tag": self.tag, "last": 0}

    def values(self, upd, absent_rate):
        base = LANES_PER_BANK * upd["lane_offset"]
        row = self.model.rows[upd["row"]]
        result = []
        for x in range(self.lanes):
            old = row[base + x] if base + x < self.lanes else None
            present = 0 if self.rng.random() < absent_rate else 1
            result.append((present, self.value(old)))
        return result

    def initialize(self):
        for row in range(self.check_rows):
            upd = {"row": row, "op": OVERWRITE, "drain": 0, "fp32": 0, "drain_addr": 0, "lane_offset": 0,
                   "out_lanes": self.lanes, "tag": self.tag, "last": 0}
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
                   "lane_offset": 0, "out_lanes": self.lanes, "tag": self.tag, "last": int(row == self.check_rows - 1)}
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
    print(f"{counts['updates']} updates ({counts['drains']} drains, {counts['lasts']} last, "
          f"{counts['gap3']} at gap 3, {counts['gap4']} at gap 4) written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
