#!/usr/bin/env python3
"""Write fnp_ce stimulus, one line a cycle, and the expected engine outputs.

The model follows the engine modes of the interface specification: OS
accumulates per slot and drains a tile as four rows, WS and IS chain the four
products of a column (row) in PE order. Output timing follows the package
latencies: a WS or IS step leaves CE_CHAIN_LATENCY cycles after it enters,
and OS tiles drain in the order they end, one row a cycle, the first row
CE_OS_DRAIN_DELAY cycles after the tile's last step when the port is free.
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mac"))

from gen_mac_cases import bf16_to_f32_bits, expected  # noqa: E402

PE_DIM = 4
SLOTS = 4
MAC_LATENCY = 4
CE_CHAIN_LATENCY = PE_DIM * MAC_LATENCY + 1
CE_OS_DRAIN_DELAY = MAC_LATENCY + 1
MODE_OS, MODE_WS, MODE_IS = 0, 1, 2
KIND_COMPUTE, KIND_PRELOAD = 0, 1
ACC_ROWS = 512
UMEM_WORDS = 1 << 16

ABSENT = (0, 0)


def fma(a, b, c):
    """RN(c + a*b) with present bits; each argument is (present, bits)."""
    a_present, a_bits = a
    b_present, b_bits = b
    c_present, c_bits = c
    a32, b32 = bf16_to_f32_bits([a_bits, b_bits])
    return expected((a_present, a_bits, b_present, b_bits, c_present, c_bits), a32, b32)


class Update:
    FIELDS = ("row", "op", "drain", "drain_fp32", "drain_addr", "lane_offset", "reduce_log2",
              "out_lanes", "tag", "last")
    WIDTHS = (9, 2, 1, 1, 16, 4, 3, 8, 3, 1)

    def __init__(self, rng):
        for name, width in zip(self.FIELDS, self.WIDTHS):
            setattr(self, name, rng.getrandbits(width))

    def values(self):
        return [getattr(self, name) for name in self.FIELDS]


class Step:
    def __init__(self, mode, kind, slot, pe_index, first, last, update, pitch, a, b):
        self.mode = mode
        self.kind = kind
        self.slot = slot
        self.pe_index = pe_index
        self.first = first
        self.last = last
        self.update = update
        self.pitch = pitch
        self.a = a
        self.b = b

    def line(self):
        fields = [1, self.mode, self.kind, self.slot, self.pe_index, self.first, self.last]
        fields += self.update.values() + [self.pitch]
        fields += [bits for _, bits in self.a] + [sum(p << i for i, (p, _) in enumerate(self.a))]
        fields += [bits for _, bits in self.b] + [sum(p << i for i, (p, _) in enumerate(self.b))]
        return " ".join(f"{x:x}" for x in fields)


IDLE_LINE = " ".join(["0"] * 28)
RESET_LINE = " ".join(["2"] + ["0"] * 27)


class Model:
    """Engine state and the expected outputs with their cycles."""

    def __init__(self):
        self.acc = [[[ABSENT] * SLOTS for _ in range(PE_DIM)] for _ in range(PE_DIM)]
        self.stat = [[[ABSENT] * SLOTS for _ in range(PE_DIM)] for _ in range(PE_DIM)]
        self.outputs = []
        self.port_free = 0
        self.drain_end = [-1] * SLOTS

    def step(self, cycle, step):
        if step.kind == KIND_PRELOAD:
            for k in range(PE_DIM):
                if step.mode == MODE_WS:
                    self.stat[step.pe_index][k][step.slot] = step.b[k]
                else:
                    self.stat[k][step.pe_index][step.slot] = step.a[k]
            return
        if step.mode == MODE_OS:
            self.os_step(cycle, step)
        elif step.mode == MODE_WS:
            sums = []
            for col in range(PE_DIM):
                partial = ABSENT
                for row in range(PE_DIM):
                    partial = fma(step.a[row], self.stat[row][col][step.slot], partial)
                sums.append(partial)
            self.emit(cycle + CE_CHAIN_LATENCY, sums, step.update.values())
        else:
            sums = []
            for row in range(PE_DIM):
                partial = ABSENT
                for col in range(PE_DIM):
                    partial = fma(self.stat[row][col][step.slot], step.b[col], partial)
                sums.append(partial)
            self.emit(cycle + CE_CHAIN_LATENCY, sums, step.update.values())

    def os_step(self, cycle, step):
        for row in range(PE_DIM):
            for col in range(PE_DIM):
                addend = ABSENT if step.first else self.acc[row][col][step.slot]
                self.acc[row][col][step.slot] = fma(step.a[row], step.b[col], addend)
        if not step.last:
            return
        start = max(cycle + CE_OS_DRAIN_DELAY - 1, self.port_free)
        for row in range(PE_DIM):
            update = step.update.values()
            update[0] = (step.update.row + row) % ACC_ROWS
            update[4] = (step.update.drain_addr + row * step.pitch) % UMEM_WORDS
            update[9] = step.update.last if row == PE_DIM - 1 else 0
            sums = [self.acc[row][col][step.slot] for col in range(PE_DIM)]
            self.emit(start + row + 1, sums, update)
        self.port_free = start + PE_DIM
        self.drain_end[step.slot] = start + PE_DIM - 1

    def emit(self, cycle, sums, update):
        self.outputs.append((cycle, sums, update))

    def reset(self, cycle):
        """Reset in cycle: work still inside the engine is lost."""
        self.outputs = [entry for entry in self.outputs if entry[0] <= cycle]
        self.port_free = cycle + 1
        self.drain_end = [-1] * SLOTS

    def os_last_allowed(self, cycle, slot):
        """A tile may end only when the slot's previous drain is done by the capture."""
        return self.drain_end[slot] <= cycle + MAC_LATENCY


def bf16_value(rng):
    pick = rng.random()
    if pick < 0.03:
        return rng.choice((0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC1, 0x0001, 0x807F))
    exponent = max(1, min(254, 127 + int(rng.gauss(0, 6))))
    return (rng.getrandbits(1) << 15) | (exponent << 7) | rng.getrandbits(7)


def lanes(rng, absent_rate):
    return [(0 if rng.random() < absent_rate else 1, bf16_value(rng)) for _ in range(PE_DIM)]


class Generator:
    def __init__(self, rng):
        self.rng = rng
        self.model = Model()
        self.lines = []
        self.last_use = [[-100] * SLOTS for _ in range(3)]

    @property
    def cycle(self):
        return len(self.lines)

    def idle(self, cycles=1):
        for _ in range(cycles):
            self.lines.append(IDLE_LINE)

    def issue(self, step):
        if step.kind == KIND_COMPUTE:
            self.last_use[step.mode][step.slot] = self.cycle
        self.model.step(self.cycle, step)
        self.lines.append(step.line())

    def new_step(self, mode, kind, slot, pe_index=0, first=0, last=0, absent_rate=0.05):
        rng = self.rng
        return Step(mode, kind, slot, pe_index, first, last, Update(rng), rng.getrandbits(16),
                    lanes(rng, absent_rate), lanes(rng, absent_rate))

    def reset(self, cycles):
        for _ in range(cycles):
            self.model.reset(self.cycle)
            self.lines.append(RESET_LINE)

    def drain(self):
        """Idle until the engine holds no work, as a mode change requires."""
        target = max(self.model.port_free + 2, self.cycle + CE_CHAIN_LATENCY + 1)
        self.idle(max(0, target - self.cycle))

    def output_stationary(self, tiles, skip_rate, absent_rate, max_len, rotate=True, stop_at=None):
        """OS tiles in every slot. With rotate the slot follows the cycle count,
        otherwise any slot whose last step is MAC_LATENCY cycles old may go."""
        rng = self.rng
        queue = [[] for _ in range(SLOTS)]
        for slot in range(SLOTS):
            for _ in range(tiles):
                length = rng.randint(1, max_len)
                queue[slot] += [(index == 0, index == length - 1) for index in range(length)]
        start = self.cycle
        while any(queue):
            if stop_at is not None and self.cycle - start >= stop_at:
                return
            if rotate:
                slot = self.cycle % SLOTS
            else:
                ready = [s for s in range(SLOTS)
                         if queue[s] and self.cycle - self.last_use[MODE_OS][s] >= MAC_LATENCY]
                slot = rng.choice(ready) if ready else 0
            if not queue[slot] or rng.random() < skip_rate or \
                    self.cycle - self.last_use[MODE_OS][slot] < MAC_LATENCY:
                self.idle()
                continue
            first, last = queue[slot][0]
            if last and not self.model.os_last_allowed(self.cycle, slot):
                self.idle()
                continue
            queue[slot].pop(0)
            self.issue(self.new_step(MODE_OS, KIND_COMPUTE, slot, first=int(first), last=int(last),
                                     absent_rate=absent_rate))
        self.drain()

    def stationary(self, mode, computes, skip_rate, absent_rate, stop_at=None):
        rng = self.rng
        start = self.cycle
        for slot in range(SLOTS):
            for pe_index in range(PE_DIM):
                self.issue(self.new_step(mode, KIND_PRELOAD, slot, pe_index, absent_rate=absent_rate))
        done = 0
        while done < computes:
            if stop_at is not None and self.cycle - start >= stop_at:
                return
            if rng.random() < skip_rate:
                self.idle()
                continue
            if rng.random() < 0.1:
                # Reload one stationary register once its last reader has passed
                slot = rng.randrange(SLOTS)
                pe_index = rng.randrange(PE_DIM)
                if self.cycle - self.last_use[mode][slot] >= MAC_LATENCY * pe_index:
                    self.issue(self.new_step(mode, KIND_PRELOAD, slot, pe_index,
                                             absent_rate=absent_rate))
                    continue
            self.issue(self.new_step(mode, KIND_COMPUTE, rng.randrange(SLOTS),
                                     absent_rate=absent_rate))
            done += 1
        self.drain()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stimulus", required=True)
    parser.add_argument("--expected", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rounds", type=int, default=6)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    gen = Generator(rng)
    gen.idle(2)

    # Back-to-back tiles of four steps keep the drain port busy every cycle
    gen.output_stationary(tiles=6, skip_rate=0.0, absent_rate=0.0, max_len=4)
    for _ in range(args.rounds):
        gen.output_stationary(tiles=8, skip_rate=0.15, absent_rate=0.05, max_len=8)
        gen.output_stationary(tiles=10, skip_rate=0.0, absent_rate=0.02, max_len=3)
        gen.output_stationary(tiles=8, skip_rate=0.1, absent_rate=0.05, max_len=6, rotate=False)
        gen.stationary(MODE_WS, computes=300, skip_rate=0.2, absent_rate=0.05)
        gen.stationary(MODE_IS, computes=300, skip_rate=0.2, absent_rate=0.05)
    gen.stationary(MODE_WS, computes=200, skip_rate=0.0, absent_rate=0.3)
    gen.stationary(MODE_IS, computes=200, skip_rate=0.0, absent_rate=0.3)
    gen.output_stationary(tiles=6, skip_rate=0.3, absent_rate=0.4, max_len=5)

    # Resets with tiles draining and chains in flight, each followed by a step
    # in the first cycle after reset
    gen.output_stationary(tiles=6, skip_rate=0.0, absent_rate=0.05, max_len=4, stop_at=70)
    gen.reset(2)
    gen.stationary(MODE_WS, computes=100, skip_rate=0.1, absent_rate=0.05, stop_at=60)
    gen.reset(1)
    gen.output_stationary(tiles=4, skip_rate=0.1, absent_rate=0.05, max_len=4)
    gen.stationary(MODE_IS, computes=100, skip_rate=0.0, absent_rate=0.05, stop_at=40)
    gen.reset(3)
    gen.stationary(MODE_IS, computes=60, skip_rate=0.0, absent_rate=0.05)
    gen.idle(4)

    with open(args.stimulus, "w", encoding="ascii") as out:
        out.write("\n".join(gen.lines) + "\n")
    with open(args.expected, "w", encoding="ascii") as out:
        for cycle, sums, update in sorted(gen.model.outputs, key=lambda entry: entry[0]):
            present = sum(p << lane for lane, (p, _) in enumerate(sums))
            fields = [cycle] + [bits for _, bits in sums] + [present] + update
            out.write(" ".join(f"{x:x}" for x in fields) + "\n")
    print(f"{gen.cycle} cycles, {len(gen.model.outputs)} outputs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
