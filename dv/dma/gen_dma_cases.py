#!/usr/bin/env python3
"""Stimulus and expected images for the fnp_dma testbench.

Expected memory contents follow the DMA_LOAD and DMA_STORE rules of the
interface specification: rows in (i1, i2, i3) order, addresses modulo 2^40
and 2^16, row byte b in byte b mod 16 of word b / 16, loads zero the tail of
a row's last word and stores write exactly the row's bytes.
"""

import argparse
import os
import random

DRAM_SPAN = 1 << 40
UMEM_WORDS = 1 << 16
BEAT = 32
WORD = 16
GUARD = 64
RESP_SLVERR = 2
RESP_DECERR = 3


class Command:
    def __init__(self, kind, index, dram, umem, row_bytes, counts, umem_strides, dram_strides):
        self.kind = kind
        self.index = index
        self.dram = dram % DRAM_SPAN
        self.umem = umem % UMEM_WORDS
        self.row_bytes = row_bytes
        self.counts = counts
        self.umem_strides = umem_strides
        self.dram_strides = dram_strides

    def rows(self):
        c1, c2, c3 = self.counts
        u1, u2, u3 = self.umem_strides
        s1, s2, s3 = self.dram_strides
        for i3 in range(c3):
            for i2 in range(c2):
                for i1 in range(c1):
                    dram = (self.dram + i1 * s1 + i2 * s2 + i3 * s3) % DRAM_SPAN
                    umem = (self.umem + i1 * u1 + i2 * u2 + i3 * u3) % UMEM_WORDS
                    yield dram, umem

    def total_bytes(self):
        c1, c2, c3 = self.counts
        return self.row_bytes * c1 * c2 * c3

    def line(self):
        fields = [self.kind, "%x" % self.index, "%x" % self.dram, "%x" % self.umem, str(self.row_bytes)]
        fields += [str(c) for c in self.counts]
        fields += ["%x" % u for u in self.umem_strides]
        fields += ["%x" % s for s in self.dram_strides]
        return " ".join(fields)


class Case:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.lines = []
        self.umem = [self.rng.getrandbits(128) for _ in range(UMEM_WORDS)]
        self.umem_init = list(self.umem)
        self.dram = {}
        self.dram_init = {}
        self.dram_checked = set()
        self.umem_skip = set()
        self.dram_skip = set()
        self.errors = []
        self.error_windows = []
        self.next_index = 0x7FFFFFF0
        self.phase = []
        self.dram_cursor = 0x12_3400_0000
        self.umem_cursor = 0x0100

    # Memory set-up
    def dram_byte(self, addr):
        addr %= DRAM_SPAN
        if addr not in self.dram:
            self.dram[addr] = self.rng.getrandbits(8)
            self.dram_init[addr] = self.dram[addr]
        return self.dram[addr]

    def cover_dram(self, start, length):
        first = (start // BEAT) * BEAT - GUARD
        last = -(-(start + length) // BEAT) * BEAT + GUARD
        for addr in range(first, last):
            self.dram_byte(addr)
            self.dram_checked.add(addr % DRAM_SPAN)

    def alloc_dram(self, extent, offset=None):
        if offset is None:
            offset = self.rng.randrange(BEAT)
        start = self.dram_cursor + offset
        self.dram_cursor = -(-(start + extent + 2 * GUARD) // 256) * 256 + 256
        return start

    def alloc_umem(self, extent):
        start = self.umem_cursor
        self.umem_cursor = (self.umem_cursor + extent + self.rng.randrange(1, 8)) % UMEM_WORDS
        return start

    def resp_of(self, start, length):
        for low, high, resp in self.error_windows:
            if start < high and low < start + length:
                return resp
        return 0

    # Commands
    def add(self, kind, dram, umem, row_bytes, counts, umem_strides, dram_strides, skip=False):
        cmd = Command(kind, self.next_index, dram, umem, row_bytes, counts, umem_strides,
                      dram_strides)
        self.next_index = (self.next_index + 1) % (1 << 32)
        self.phase.append(cmd)
        self.lines.append(cmd.line())
        resp = 0
        for row_dram, _ in cmd.rows():
            self.cover_dram(row_dram, row_bytes)
            resp = resp or self.resp_of(row_dram, row_bytes)
        if resp:
            self.errors.append((cmd.index, resp))
        cmd.skip = skip or resp != 0
        return cmd

    def fetch(self, addr, count):
        self.cover_dram(addr, 64 * count)
        self.lines.append("F %x %d" % (addr, count))

    def end_phase(self, interrupted=False):
        for cmd in self.phase:
            if cmd.kind == "L":
                self.apply_load(cmd, interrupted or cmd.skip)
        for cmd in self.phase:
            if cmd.kind == "S":
                self.apply_store(cmd, interrupted or cmd.skip)
        self.phase = []
        self.lines.append("X" if interrupted else "P")

    # Reference semantics
    def apply_load(self, cmd, skip):
        words = -(-cmd.row_bytes // WORD)
        for row_dram, row_umem in cmd.rows():
            data = bytes(self.dram_byte(row_dram + b) for b in range(cmd.row_bytes))
            data += bytes(words * WORD - cmd.row_bytes)
            for w in range(words):
                addr = (row_umem + w) % UMEM_WORDS
                if skip:
                    self.umem_skip.add(addr)
                else:
                    self.umem[addr] = int.from_bytes(data[w * WORD:(w + 1) * WORD], "little")

    def apply_store(self, cmd, skip):
        words = -(-cmd.row_bytes // WORD)
        for row_dram, row_umem in cmd.rows():
            data = b"".join(self.umem[(row_umem + w) % UMEM_WORDS].to_bytes(WORD, "little")
                            for w in range(words))
            for b in range(cmd.row_bytes):
                addr = (row_dram + b) % DRAM_SPAN
                if skip:
                    self.dram_skip.add(addr)
                else:
                    self.dram[addr] = data[b]

    # Random strided command
    def random_command(self, kind):
        rng = self.rng
        pick = rng.random()
        if pick < 0.3:
            row_bytes = rng.randint(1, 48)
        elif pick < 0.85:
            row_bytes = rng.randint(49, 700)
        else:
            row_bytes = rng.randint(1000, 5000)
        words = -(-row_bytes // WORD)
        counts = [rng.randint(1, 5), rng.randint(1, 3), rng.randint(1, 2)]
        if rng.random() < 0.2:
            s1 = rng.randint(1, row_bytes)
            u1 = rng.randint(0, words)
        else:
            s1 = row_bytes + rng.randint(0, 80)
            u1 = words + rng.randint(0, 3)
        s2 = counts[0] * s1 + rng.randint(0, 100)
        u2 = counts[0] * u1 + rng.randint(0, 4)
        s3 = counts[1] * s2 + rng.randint(0, 100)
        u3 = counts[1] * u2 + rng.randint(0, 4)
        dram_extent = (counts[2] - 1) * s3 + (counts[1] - 1) * s2 + (counts[0] - 1) * s1 + row_bytes
        umem_extent = (counts[2] - 1) * u3 + (counts[1] - 1) * u2 + (counts[0] - 1) * u1 + words
        if rng.random() < 0.25:
            # Start just below a 4 KiB page to force a split
            self.dram_cursor = -(-self.dram_cursor // 4096) * 4096 + 4096
            dram = self.alloc_dram(dram_extent, offset=4096 - rng.randint(1, 100))
        else:
            dram = self.alloc_dram(dram_extent)
        umem = self.alloc_umem(umem_extent)
        return self.add(kind, dram, umem, row_bytes, counts, [u1, u2, u3], [s1, s2, s3])

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "cmds.txt"), "w") as f:
            if self.error_windows:
                windows = {resp: (low, high) for low, high, resp in self.error_windows}
                slv = windows.get(RESP_SLVERR, (0, 0))
                dec = windows.get(RESP_DECERR, (0, 0))
                f.write("E %x %x %x %x\n" % (slv[0], slv[1], dec[0], dec[1]))
            for line in self.lines:
                f.write(line + "\n")
        with open(os.path.join(out, "dram_init.txt"), "w") as f:
            write_runs(f, sorted(self.dram_init), self.dram_init)
        expected = sorted(a for a in self.dram_checked if a not in self.dram_skip)
        with open(os.path.join(out, "dram_expect.txt"), "w") as f:
            write_runs(f, expected, self.dram)
        with open(os.path.join(out, "umem_expect.txt"), "w") as f:
            for addr in range(UMEM_WORDS):
                if addr not in self.umem_skip:
                    f.write("%04x %032x\n" % (addr, self.umem[addr]))
        with open(os.path.join(out, "errors.txt"), "w") as f:
            for index, resp in self.errors:
                f.write("%x %d\n" % (index, resp))


def write_runs(f, addrs, values):
    """Contiguous bytes as lines of address, count and little-endian data."""
    run = []
    for addr in addrs + [None]:
        if run and (addr is None or addr != run[-1] + 1 or len(run) == BEAT):
            data = int.from_bytes(bytes(values[a] for a in run), "little")
            f.write("%x %d %x\n" % (run[0], len(run), data))
            run = []
        if addr is not None:
            run.append(addr)


def write_umem_init(case, out):
    with open(os.path.join(out, "umem_init.hex"), "w") as f:
        for word in case.umem_init:
            f.write("%032x\n" % word)


# Tests
def test_strided(case):
    rng = case.rng
    for _ in range(4):
        for _ in range(3):
            case.random_command("L")
            case.random_command("S")
        case.end_phase()
    # Wrap of both address spaces
    words = 20
    case.cover_dram(DRAM_SPAN - 300, 300)
    case.add("L", DRAM_SPAN - 300 + 3, UMEM_WORDS - 12, 300, [3, 1, 1], [words, 0, 0], [90, 0, 0])
    case.end_phase()
    case.add("S", DRAM_SPAN - 200 + 17, UMEM_WORDS - 40, 150, [2, 2, 1],
             [8, 0x10, 0], [200, 0xFFFF_FF00, 0])
    case.end_phase()
    # Rows that overwrite each other: the later row wins
    dram = case.alloc_dram(600)
    case.add("L", dram, case.alloc_umem(64), 100, [4, 2, 1], [3, 1, 0], [37, 5, 0])
    case.add("S", case.alloc_dram(600), case.alloc_umem(64), 90, [4, 2, 1], [6, 2, 0], [40, 3, 0])
    case.end_phase()
    del rng


def big_pair(case, row_bytes, rows, offset, dram_gap=0, umem_gap=0):
    words = -(-row_bytes // WORD)
    span = row_bytes + dram_gap
    case.dram_cursor = -(-case.dram_cursor // 4096) * 4096
    load_dram = case.alloc_dram(rows * span, offset=offset)
    case.dram_cursor = -(-case.dram_cursor // 4096) * 4096
    store_dram = case.alloc_dram(rows * span, offset=offset)
    load_umem = case.alloc_umem(rows * (words + umem_gap))
    store_umem = case.alloc_umem(rows * (words + umem_gap))
    case.add("L", load_dram, load_umem, row_bytes, [rows, 1, 1], [words + umem_gap, 0, 0],
             [span, 0, 0])
    case.add("S", store_dram, store_umem, row_bytes, [rows, 1, 1], [words + umem_gap, 0, 0],
             [span, 0, 0])


def test_bandwidth(case):
    big_pair(case, 4096, 64, 0)
    case.end_phase()
    big_pair(case, 4000, 64, 7, dram_gap=96, umem_gap=2)
    case.end_phase()
    big_pair(case, 512, 256, 0)
    case.end_phase()
    big_pair(case, 500, 256, 5, dram_gap=12, umem_gap=1)
    case.end_phase()


def test_interrupt(case):
    case.dram_cursor = -(-case.dram_cursor // 4096) * 4096
    big_pair(case, 8192, 16, 0)
    case.end_phase(interrupted=True)
    for _ in range(3):
        case.random_command("L")
        case.random_command("S")
    case.end_phase()


def test_errors(case):
    slverr = 0x45_6700_0000
    decerr = 0x45_6780_0000
    case.error_windows = [(slverr, slverr + 4096, RESP_SLVERR),
                          (decerr, decerr + 4096, RESP_DECERR)]
    # Rows before, inside and after each window, loads first and stores next,
    # with command fetches into both windows and beside them
    for kind, offset in (("L", 5), ("S", 9)):
        for window in (slverr, decerr):
            case.add(kind, window - 1024 + offset, case.alloc_umem(300), 200, [20, 1, 1],
                     [13, 0, 0], [300, 0, 0])
            case.fetch(window + 64 * case.rng.randrange(60), case.rng.randint(1, 4))
            case.fetch(window - 256, 4)
        for _ in range(2):
            case.random_command("L")
            case.random_command("S")
        case.end_phase()


def test_fetch(case):
    rng = case.rng
    ring = case.alloc_dram(4096 * 2, offset=0)
    ring = -(-ring // 64) * 64
    for _ in range(3):
        for _ in range(4):
            case.random_command("L")
        for _ in range(12):
            count = rng.randint(1, 4)
            slot = rng.randrange(0, 64 - count + 1)
            case.fetch(ring + 4096 * rng.randint(0, 1) + 64 * slot, count)
        case.end_phase()


def test_hold(case):
    big_pair(case, 8192, 8, 0)
    case.end_phase()
    big_pair(case, 3000, 12, 21, dram_gap=40, umem_gap=1)
    case.end_phase()


TESTS = {
    "strided": test_strided,
    "bandwidth": test_bandwidth,
    "abort": test_interrupt,
    "reset": test_interrupt,
    "errors": test_errors,
    "fetch": test_fetch,
    "hold": test_hold,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--test", required=True, choices=sorted(TESTS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    case = Case(args.seed)
    TESTS[args.test](case)
    case.write(args.out)
    write_umem_init(case, args.out)


if __name__ == "__main__":
    main()
