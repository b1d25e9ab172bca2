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
READ_BOUNDARY = 512
WRITE_BOUNDARY = 1024
MERGE_ROWS = 32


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

    def runs(self):
        """Rows grouped into runs: a row continues the run when it starts at
        the byte after the previous row's last byte."""
        runs = []
        for dram, _ in self.rows():
            if runs and dram == (runs[-1][0] + runs[-1][1] * self.row_bytes) % DRAM_SPAN:
                runs[-1][1] += 1
            else:
                runs.append([dram, 1])
        return runs

    def bursts(self):
        """Bursts of the command by the Bursts rules of the interface
        specification, as (address, beats, strobes of each beat)."""
        boundary = READ_BOUNDARY if self.kind == "L" else WRITE_BOUNDARY
        result = []
        for start, rows in self.runs():
            end = start + rows * self.row_bytes
            beat = start // BEAT
            last_beat = (end - 1) // BEAT
            while beat <= last_beat:
                first_byte = max(beat * BEAT, start)
                first_row = (first_byte - start) // self.row_bytes
                limit_row = min(first_row + MERGE_ROWS, rows)
                limit_beat = (start + limit_row * self.row_bytes - 1) // BEAT
                boundary_beat = (beat * BEAT // boundary + 1) * boundary // BEAT - 1
                close = min(last_beat, limit_beat, boundary_beat)
                strobes = []
                for b in range(beat, close + 1):
                    low = max(b * BEAT, start) - b * BEAT
                    high = min((b + 1) * BEAT, end) - b * BEAT
                    strobes.append(((1 << high) - 1) ^ ((1 << low) - 1))
                result.append(((beat * BEAT) % DRAM_SPAN, close - beat + 1, strobes))
                beat = close + 1
        return result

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
        self.fetch_errors = []
        self.error_windows = []
        self.burst_lines = []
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
        for addr, beats, strobes in cmd.bursts():
            if kind == "L":
                self.burst_lines.append("A %x %d" % (addr, beats))
            else:
                self.burst_lines.append("W %x %d" % (addr, beats))
                self.burst_lines += ["S %08x" % strobe for strobe in strobes]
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
        resp = self.resp_of(addr, 64 * count)
        if resp:
            self.fetch_errors.append((addr, resp))

    def measure_phase(self):
        self.lines.append("M")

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
        with open(os.path.join(out, "fetch_errors.txt"), "w") as f:
            for addr, resp in self.fetch_errors:
                f.write("%x %d\n" % (addr, resp))
        with open(os.path.join(out, "bursts.txt"), "w") as f:
            for line in self.burst_lines:
                f.write(line + "\n")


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
    # 256 KiB of contiguous 512-byte rows, held to the long-row floors
    big_pair(case, 512, 512, 0)
    case.measure_phase()
    case.end_phase()
    # The same rows at a pitch of 1 KiB, and contiguous from an odd start
    big_pair(case, 512, 512, 0, dram_gap=512)
    case.end_phase()
    big_pair(case, 512, 512, 5)
    case.end_phase()
    # Contiguous 32-byte rows, where the row limit sets the burst length
    big_pair(case, 32, 2048, 0)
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


def contiguous(case, kind, row_bytes, counts, offset=None, extra=(0, 0), dram=None):
    """Rows of one command that follow each other in DRAM: dimension 2 and 3
    continue the run unless extra adds a gap at their steps."""
    words = -(-row_bytes // WORD)
    s1 = row_bytes
    s2 = counts[0] * s1 + extra[0]
    s3 = counts[1] * s2 + extra[1]
    extent = (counts[2] - 1) * s3 + (counts[1] - 1) * s2 + (counts[0] - 1) * s1 + row_bytes
    if dram is None:
        dram = case.alloc_dram(extent, offset=offset)
    umem = case.alloc_umem(counts[0] * counts[1] * counts[2] * words)
    return case.add(kind, dram, umem, row_bytes, counts, [words, counts[0] * words,
                                                           counts[0] * counts[1] * words],
                    [s1, s2, s3])


def test_merge(case):
    rng = case.rng
    # Every start and end offset in a beat, three rows a command, with rows
    # from 1 to 127 bytes so that some rows share beats on both sides
    for kind in ("L", "S"):
        pairs = [(start, end) for start in range(BEAT) for end in range(BEAT)]
        rng.shuffle(pairs)
        for n, (start, end) in enumerate(pairs):
            residue = (11 * (end - start)) % BEAT
            row_bytes = residue + BEAT * rng.randint(0 if residue else 1, 3)
            contiguous(case, kind, row_bytes, [3, 1, 1], offset=start)
            if n % 128 == 127:
                case.end_phase()
        case.end_phase()
    # Runs that stop at the row limit before any boundary, and rows that lie
    # inside the beat of the row before them
    for kind in ("L", "S"):
        for row_bytes, count in ((1, 100), (7, 80), (16, 80), (32, 80), (40, 40), (64, 40),
                                 (33, 50), (96, 36)):
            contiguous(case, kind, row_bytes, [count, 1, 1], offset=rng.randrange(BEAT))
        case.end_phase()
    # Runs over dimensions 2 and 3, one run for the whole command or one per
    # dimension-1 sweep, and long rows across 1 KiB and 4 KiB boundaries
    for kind in ("L", "S"):
        contiguous(case, kind, 100, [4, 3, 2], offset=rng.randrange(BEAT))
        contiguous(case, kind, 100, [4, 3, 2], offset=rng.randrange(BEAT), extra=(32, 0))
        contiguous(case, kind, 77, [3, 2, 3], offset=rng.randrange(BEAT), extra=(0, 5))
        contiguous(case, kind, 3000, [3, 1, 1], offset=17)
        case.dram_cursor = -(-case.dram_cursor // 4096) * 4096 + 4096
        contiguous(case, kind, 500, [9, 1, 1], offset=4096 - 1100)
        case.end_phase()
    # Rows that do not continue each other keep their own bursts: a gap of
    # one byte, an overlap of one byte, and the same row twice
    for kind in ("L", "S"):
        words = 5
        for s1 in (71, 69, 0):
            dram = case.alloc_dram(3 * 71 + 70)
            case.add(kind, dram, case.alloc_umem(4 * words), 70, [4, 1, 1], [words, 0, 0],
                     [s1, 0, 0])
        case.end_phase()
    # A run across the top of the address space
    case.cover_dram(DRAM_SPAN - 256, 256)
    contiguous(case, "L", 64, [6, 1, 1], dram=DRAM_SPAN - 200 + 9)
    case.end_phase()
    contiguous(case, "S", 64, [6, 1, 1], dram=DRAM_SPAN - 200 + 9)
    case.end_phase()
    # Random merged and strided commands side by side
    for _ in range(3):
        for _ in range(4):
            kind = rng.choice("LS")
            contiguous(case, kind, rng.randint(1, 600), [rng.randint(1, 6), rng.randint(1, 3), 1],
                       extra=(rng.choice((0, 0, 16)), 0))
            case.random_command(rng.choice("LS"))
        case.end_phase()


def test_merge_errors(case):
    # One-beat SLVERR and two-beat DECERR windows in the middle of merged
    # bursts, the DECERR one across a 512-byte read boundary
    slverr = 0x45_6700_02A0
    decerr = 0x45_6780_01E0
    case.error_windows = [(slverr, slverr + BEAT, RESP_SLVERR),
                          (decerr, decerr + 2 * BEAT, RESP_DECERR)]
    for kind in ("L", "S"):
        for window in (slverr, decerr):
            base = window & ~0xFFF
            contiguous(case, kind, 100, [6, 1, 1], offset=3)
            contiguous(case, kind, 100, [12, 1, 1], dram=base + 5)
            contiguous(case, kind, 100, [6, 1, 1], offset=9)
            contiguous(case, kind, 40, [30, 1, 1], dram=base + 0x800 + 7)
            case.end_phase()


def test_merge_interrupt(case):
    case.dram_cursor = -(-case.dram_cursor // 4096) * 4096
    big_pair(case, 500, 96, 5)
    contiguous(case, "L", 40, [200, 1, 1], offset=11)
    contiguous(case, "S", 40, [200, 1, 1], offset=13)
    case.end_phase(interrupted=True)
    for _ in range(3):
        contiguous(case, "L", 300, [5, 1, 1])
        contiguous(case, "S", 300, [5, 1, 1])
        case.random_command("L")
        case.random_command("S")
    case.end_phase()


ABORT_DELAYS = (-2, -1, 0, 1, 2, 3, 4, 5, 6)


def test_abort_errors(case):
    """One failing load, store or fetch a phase, aborted when its error
    response is taken (delay 0), up to 6 cycles later, or with the response
    held back until 1 or 2 cycles after the abort (delay -1, -2). A response
    taken in or before the cycle of the abort is reported, a later one is not.
    The load's second burst answers its beat 5 with SLVERR, the fetch of four
    commands answers the second beat of its third command with SLVERR (the
    same beat), and the store's second write burst answers DECERR. The read
    responses are given beat by beat, so the tests run with +beat_resp."""
    load_dram = 0x45_6700_0000
    fetch_addr = load_dram + 512
    store_dram = 0x45_6780_0000
    case.error_windows = [(load_dram + 512 + 5 * BEAT, load_dram + 512 + 6 * BEAT, RESP_SLVERR),
                          (store_dram + 1024, store_dram + 2048, RESP_DECERR)]
    for kind, channel in (("L", "R"), ("S", "B"), ("F", "R")):
        for delay in ABORT_DELAYS:
            case.random_command("L")
            case.random_command("S")
            if kind == "L":
                case.add("L", load_dram, case.alloc_umem(64), 1024, [1, 1, 1], [64, 0, 0],
                         [1024, 0, 0])
                expected = case.errors
            elif kind == "S":
                case.add("S", store_dram, case.alloc_umem(128), 2048, [1, 1, 1], [128, 0, 0],
                         [2048, 0, 0])
                expected = case.errors
            else:
                case.fetch(fetch_addr, 4)
                expected = case.fetch_errors
            if delay < 0:
                expected.pop()
            case.lines.append("T %s %d" % (channel, delay))
            case.end_phase(interrupted=True)
    for _ in range(3):
        case.random_command("L")
        case.random_command("S")
    case.end_phase()


TESTS = {
    "strided": test_strided,
    "bandwidth": test_bandwidth,
    "abort": test_interrupt,
    "reset": test_interrupt,
    "errors": test_errors,
    "fetch": test_fetch,
    "hold": test_hold,
    "merge": test_merge,
    "merge_errors": test_merge_errors,
    "merge_abort": test_merge_interrupt,
    "merge_reset": test_merge_interrupt,
    "abort_errors": test_abort_errors,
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
