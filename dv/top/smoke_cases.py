#!/usr/bin/env python3
"""Hand-written top-level smoke cases: register reset values, PSLVERR and a DMA round trip."""

import argparse
import os
import random
import sys

BEAT = 32

# Register offsets and reset values
ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
PREC = 0x018
RING_BASE_LO = 0x020
RING_BASE_HI = 0x024
RING_SIZE = 0x028
RING_HEAD = 0x02C
RING_TAIL = 0x030
ERR_CODE = 0x040
ERR_INDEX = 0x044
ERR_NEXT = 0x048
NAN_INDEX = 0x04C
BARRIER_INDEX = 0x050
BARRIER_COUNT = 0x054
CYCLES_LO = 0x080
CYCLES_HI = 0x084

# (offset, reset value, mask); CYCLES_LO counts from reset, so only its presence is read
RESET_VALUES = [
    (ID, 0x464E5055, 0xFFFFFFFF),
    (VERSION, 0x00010000, 0xFFFFFFFF),
    (CTRL, 0, 0xFFFFFFFF),
    (STATUS, 0x00000001, 0xFFFFFFFF),
    (IRQ_STATUS, 0, 0xFFFFFFFF),
    (IRQ_ENABLE, 0, 0xFFFFFFFF),
    (PREC, 0, 0xFFFFFFFF),
    (RING_BASE_LO, 0, 0xFFFFFFFF),
    (RING_BASE_HI, 0, 0xFFFFFFFF),
    (RING_SIZE, 1, 0xFFFFFFFF),
    (RING_HEAD, 0, 0xFFFFFFFF),
    (RING_TAIL, 0, 0xFFFFFFFF),
    (ERR_CODE, 0, 0xFFFFFFFF),
    (ERR_INDEX, 0, 0xFFFFFFFF),
    (ERR_NEXT, 0, 0xFFFFFFFF),
    (NAN_INDEX, 0, 0xFFFFFFFF),
    (BARRIER_INDEX, 0, 0xFFFFFFFF),
    (BARRIER_COUNT, 0, 0xFFFFFFFF),
    (CYCLES_LO, 0, 0),
    (CYCLES_HI, 0, 0xFFFFFFFF),
    (0x088, 0, 0xFFFFFFFF),
    (0x08C, 0, 0xFFFFFFFF),
    (0x090, 0, 0xFFFFFFFF),
    (0x094, 0, 0xFFFFFFFF),
    (0x098, 0, 0xFFFFFFFF),
    (0x09C, 0, 0xFFFFFFFF),
]

READ_ONLY = [ID, VERSION, STATUS, ERR_CODE, ERR_INDEX, ERR_NEXT, NAN_INDEX, BARRIER_INDEX,
             BARRIER_COUNT, CYCLES_LO, CYCLES_HI, 0x088, 0x08C, 0x090, 0x094, 0x098, 0x09C]
UNMAPPED = [0x01C, 0x034, 0x038, 0x03C, 0x058, 0x05C, 0x07C, 0x0A0, 0x0FC, 0x100, 0x400, 0x800,
            0xFFC]

OP_DMA_LOAD = 5
OP_DMA_STORE = 6
OP_BARRIER = 8
BARRIER_IRQ = 1 << 8
SPACE_DRAM = 1
SPACE_UMEM = 2
GRANULE = 16


class Case:
    def __init__(self):
        self.apb = []
        self.meta = {"latency": 250, "backpressure": 0, "ooo": 0, "seed": 1, "watchdog": 200000}
        self.dram = {}
        self.expect = {}

    def op(self, *fields):
        self.apb.append(" ".join(f if isinstance(f, str) else f"{f:x}" for f in fields))

    def dram_bytes(self, address, data):
        for i, value in enumerate(data):
            beat = (address + i) // BEAT * BEAT
            self.dram.setdefault(beat, bytearray(BEAT))[(address + i) % BEAT] = value

    def dram_byte(self, address):
        beat = self.dram.get(address // BEAT * BEAT)
        return 0 if beat is None else beat[address % BEAT]

    def expect_byte(self, address, value):
        beat = address // BEAT * BEAT
        data, mask = self.expect.setdefault(beat, [bytearray(BEAT), 0])
        data[address % BEAT] = value
        self.expect[beat][1] = mask | (1 << (address % BEAT))

    def write(self, folder):
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "meta.txt"), "w") as f:
            for key, value in self.meta.items():
                f.write(f"{key} {value}\n")
        with open(os.path.join(folder, "apb.txt"), "w") as f:
            f.write("\n".join(self.apb + ["END"]) + "\n")
        with open(os.path.join(folder, "dram_init.txt"), "w") as f:
            for address in sorted(self.dram):
                f.write(f"{address:x} {int.from_bytes(self.dram[address], 'little'):064x}\n")
        with open(os.path.join(folder, "dram_expect.txt"), "w") as f:
            for address in sorted(self.expect):
                data, mask = self.expect[address]
                f.write(f"{address:x} {int.from_bytes(data, 'little'):064x} {mask:08x}\n")


def read_reset_values(case):
    for offset, value, mask in RESET_VALUES:
        case.op("R", offset, value, mask)


def smoke_regs(case, rng):
    case.op("MARK", "reset values")
    read_reset_values(case)

    # Change every writable register, then reset and read the reset values again.
    # The first read after reset falls in the first cycle out of reset.
    case.op("MARK", "values written")
    case.op("W", IRQ_ENABLE, 0xF)
    case.op("W", PREC, 0x55)
    case.op("W", RING_BASE_LO, 0x12345640)
    case.op("W", RING_BASE_HI, 0xAB)
    case.op("W", RING_SIZE, 0x100)
    case.op("W", RING_TAIL, 0x10)
    case.op("W", RING_HEAD, 0x10)
    case.op("R", IRQ_ENABLE, 0xF, 0xF)
    case.op("R", PREC, 0x55, 0xFF)
    case.op("R", RING_BASE_LO, 0x12345640, 0xFFFFFFFF)
    case.op("R", RING_BASE_HI, 0xAB, 0xFF)
    case.op("R", RING_SIZE, 0x100, 0xFFFFFFFF)
    case.op("R", RING_TAIL, 0x10, 0xFFFFFFFF)
    case.op("R", RING_HEAD, 0x10, 0xFFFFFFFF)
    case.op("RESET", rng.randint(1, 8))
    case.op("MARK", "reset values after a reset")
    read_reset_values(case)


def smoke_pslverr(case, rng):
    case.op("MARK", "unmapped offsets")
    for offset in UNMAPPED:
        case.op("RE", offset)
        case.op("WE", offset, rng.getrandbits(32))
    case.op("MARK", "read-only registers")
    for offset in READ_ONLY:
        case.op("WE", offset, rng.getrandbits(32))
    case.op("MARK", "refused writes change nothing")
    case.op("WE", RING_SIZE, 3)
    case.op("R", RING_SIZE, 1, 0xFFFFFFFF)
    case.op("WE", PREC, 0x3)
    case.op("R", PREC, 0, 0xFFFFFFFF)
    read_reset_values(case)


def region(space, base, length_granules):
    low = base & 0xFFFFFFFF
    high = ((base >> 32) & 0xFF) | (length_granules << 8) | (space << 30)
    return [low, high]


def covering_region(space, first_byte, last_byte):
    first = first_byte // GRANULE
    return region(space, first * GRANULE, last_byte // GRANULE - first + 1)


def dma_command(opcode, dram, uaddr, row_bytes, counts, umem_strides, dram_strides, read, write):
    words = [0] * 16
    words[0] = opcode
    words[1] = dram & 0xFFFFFFFF
    words[2] = ((dram >> 32) & 0xFF) | (uaddr << 16)
    words[3] = row_bytes
    words[4] = counts[0] | (counts[1] << 16)
    words[5] = counts[2] | (umem_strides[0] << 16)
    words[6] = umem_strides[1] | (umem_strides[2] << 16)
    words[7], words[8], words[9] = dram_strides
    words[12:14] = read
    words[14:16] = write
    return words


def rows(base, counts, strides):
    for i3 in range(counts[2]):
        for i2 in range(counts[1]):
            for i1 in range(counts[0]):
                yield base + i1 * strides[0] + i2 * strides[1] + i3 * strides[2]


def smoke_dma(case, rng):
    ring_base = 0x0000_10000
    src = 0x0000_20013
    dst = 0x0000_30007
    uaddr = 0x0100
    row_bytes = 100
    counts = (3, 2, 1)
    row_words = (row_bytes + 15) // 16
    umem_strides = (row_words + 1, 4 * row_words, 0)
    src_strides = (0x80, 0x200, 0)
    dst_strides = (0x70, 0x180, 0)

    src_rows = list(rows(src, counts, src_strides))
    dst_rows = list(rows(dst, counts, dst_strides))
    umem_rows = list(rows(uaddr, counts, umem_strides))
    umem_first = uaddr * 16
    umem_last = (max(umem_rows) + row_words) * 16 - 1
    umem_region = covering_region(SPACE_UMEM, umem_first, umem_last)
    src_region = covering_region(SPACE_DRAM, src, max(src_rows) + row_bytes - 1)
    dst_region = covering_region(SPACE_DRAM, dst, max(dst_rows) + row_bytes - 1)

    # Source rows, and unrelated data in the gaps so a wrong offset shows
    for address in range(src - 64, max(src_rows) + row_bytes + 64):
        case.dram_bytes(address, [rng.getrandbits(8)])
    commands = [
        dma_command(OP_DMA_LOAD, src, uaddr, row_bytes, counts, umem_strides, src_strides,
                    src_region, umem_region),
        dma_command(OP_DMA_STORE, dst, uaddr, row_bytes, counts, umem_strides, dst_strides,
                    umem_region, dst_region),
        [OP_BARRIER | BARRIER_IRQ] + [0] * 15,
    ]
    for slot, words in enumerate(commands):
        case.dram_bytes(ring_base + 64 * slot, b"".join(w.to_bytes(4, "little") for w in words))

    # Destination rows carry the source rows, everything around them keeps its value
    for address in range(dst // BEAT * BEAT - BEAT, (max(dst_rows) + row_bytes) // BEAT * BEAT
                         + 2 * BEAT):
        case.expect_byte(address, case.dram_byte(address))
    for src_row, dst_row in zip(src_rows, dst_rows):
        for b in range(row_bytes):
            case.expect_byte(dst_row + b, case.dram_byte(src_row + b))
    for address in range(src, max(src_rows) + row_bytes):
        case.expect_byte(address, case.dram_byte(address))

    case.op("W", RING_BASE_LO, ring_base & 0xFFFFFFFF)
    case.op("W", RING_BASE_HI, ring_base >> 32)
    case.op("W", RING_SIZE, 4)
    case.op("W", IRQ_ENABLE, 1)
    case.op("W", RING_HEAD, len(commands))
    case.op("W", CTRL, 1)
    case.op("MARK", "running")
    case.op("WAITIRQ", 100000)
    case.op("R", IRQ_STATUS, 1, 0xF)
    case.op("R", BARRIER_COUNT, 1, 0xFFFFFFFF)
    case.op("R", BARRIER_INDEX, len(commands) - 1, 0xFFFFFFFF)
    case.op("R", RING_TAIL, len(commands), 0xFFFFFFFF)
    case.op("R", ERR_CODE, 0, 0xF)
    case.op("R", STATUS, 0, 0x1E)
    case.op("W", IRQ_STATUS, 1)
    case.op("R", IRQ_STATUS, 0, 0xF)


def smoke_dma_bp(case, rng):
    case.meta.update(backpressure=50, ooo=1)
    smoke_dma(case, rng)


def smoke_dma_oldest_last(case, rng):
    case.meta.update(backpressure=30, ooo=2)
    smoke_dma(case, rng)


CASES = {
    "smoke_regs": smoke_regs,
    "smoke_pslverr": smoke_pslverr,
    "smoke_dma": smoke_dma,
    "smoke_dma_bp": smoke_dma_bp,
    "smoke_dma_oldest_last": smoke_dma_oldest_last,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    case = Case()
    case.meta["seed"] = args.seed
    CASES[args.case](case, random.Random(args.seed))
    case.write(args.folder)
    return 0


if __name__ == "__main__":
    sys.exit(main())
