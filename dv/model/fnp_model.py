"""Transaction-level reference model of Fulvetta-NPU."""

import itertools

import numpy as np

import fnp_numerics as fn

NUM_ENGINES = 32
PE_DIM = 4
LANES = 4 * NUM_ENGINES
LANES_LOG2 = LANES.bit_length() - 1
ACC_ROWS = 512
ACC_BANKS = LANES // 8
UMEM_WORDS = 1 << 16
UMEM_BANK_WORDS = 2048
LOOP_LEVELS = 6

# Engines of the build that a case is generated for (gen_case.py --engines). The model
# still computes the full build. A smaller build drops the upper address bits of its
# unified memory and has fewer lanes, so check_build refuses a case that would mean
# something else there.
BUILD_ENGINES = NUM_ENGINES

# Opcodes
OP_NOP = 0
OP_LOOP = 1
OP_PARAM = 2
OP_CONFIG = 3
OP_CONTRACT = 4
OP_DMA_LOAD = 5
OP_DMA_STORE = 6
OP_VECTOR = 7
OP_BARRIER = 8
SCOREBOARD_OPS = (OP_CONTRACT, OP_DMA_LOAD, OP_DMA_STORE, OP_VECTOR)

# Error codes
ERR_ILLEGAL_OPCODE = 1
ERR_ILLEGAL_FORMAT = 2
ERR_ILLEGAL_FIELD = 3
ERR_REGION_OVERLAP = 4
ERR_SLVERR = 8
ERR_DECERR = 9
ERR_FETCH_SLVERR = 10
ERR_FETCH_DECERR = 11

# Spaces
SPACE_NONE = 0
SPACE_DRAM = 1
SPACE_UMEM = 2
SPACE_ACC = 3

# Modes, patterns, formats
MODE_OS = 0
MODE_WS = 1
MODE_IS = 2
IDENTITY = 0
BROADCAST = 1
ROW_MCAST = 2
COL_MCAST = 3
BAND = 4
GRID = 5
FMT_BF16 = 0
FMT_FP32 = 1
FMT_INT8 = 2
FMT_ACT = 4
FMT_WGT = 5
FMT_GRAD = 6
FMT_ACCUM = 7

# Register offsets
REG = {
    "ID": 0x000, "VERSION": 0x004, "CTRL": 0x008, "STATUS": 0x00C,
    "IRQ_STATUS": 0x010, "IRQ_ENABLE": 0x014, "PREC": 0x018,
    "RING_BASE_LO": 0x020, "RING_BASE_HI": 0x024, "RING_SIZE": 0x028,
    "RING_HEAD": 0x02C, "RING_TAIL": 0x030,
    "ERR_CODE": 0x040, "ERR_INDEX": 0x044, "ERR_NEXT": 0x048, "NAN_INDEX": 0x04C,
    "BARRIER_INDEX": 0x050, "BARRIER_COUNT": 0x054,
    "CYCLES_LO": 0x080, "CYCLES_HI": 0x084, "MAC_BUSY_LO": 0x088, "MAC_BUSY_HI": 0x08C,
    "CONFLICT_LO": 0x090, "CONFLICT_HI": 0x094, "DMA_STALL_LO": 0x098, "DMA_STALL_HI": 0x09C,
}
REG_RESET = {
    "ID": 0x464E5055, "VERSION": 0x00010000, "CTRL": 0, "STATUS": 0x1, "IRQ_STATUS": 0,
    "IRQ_ENABLE": 0, "PREC": 0, "RING_BASE_LO": 0, "RING_BASE_HI": 0, "RING_SIZE": 1,
    "RING_HEAD": 0, "RING_TAIL": 0, "ERR_CODE": 0, "ERR_INDEX": 0, "ERR_NEXT": 0,
    "NAN_INDEX": 0, "BARRIER_INDEX": 0, "BARRIER_COUNT": 0,
}
STATUS_IDLE = 1 << 0
STATUS_STOPPED = 1 << 1
STATUS_ABORTING = 1 << 2
STATUS_ABORT_DONE = 1 << 3
STATUS_NAN_SEEN = 1 << 4
IRQ_BARRIER = 1 << 0
IRQ_ERROR = 1 << 1
IRQ_NAN = 1 << 2
IRQ_ABORT_DONE = 1 << 3


class CaseError(Exception):
    """A command list whose outcome the specification leaves open."""


def field(word, hi, lo):
    return (word >> lo) & ((1 << (hi - lo + 1)) - 1)


def put(value, hi, lo):
    width = hi - lo + 1
    return (int(value) & ((1 << width) - 1)) << lo


# Command encoders


def region(space=SPACE_NONE, base=0, length=0):
    """Two region words, base in bytes and length in 16-byte granules."""
    low = base & 0xFFFFFFFF
    high = put(base >> 32, 7, 0) | put(length, 29, 8) | put(space, 31, 30)
    return [low, high]


def umem_region(word, words):
    return region(SPACE_UMEM, (word % UMEM_WORDS) * 16, words)


def acc_region(row, rows, lane=0, lanes=LANES):
    """Whole rows when the lanes span a full row, else one lane range of one row."""
    if lanes == LANES and lane == 0:
        return region(SPACE_ACC, row * 512, rows * 32)
    assert rows == 1
    return region(SPACE_ACC, row * 512 + lane * 4, (lanes + 3) // 4)


def dram_region(address, length_bytes):
    first = address // 16
    last = (address + length_bytes - 1) // 16
    return region(SPACE_DRAM, first * 16, last - first + 1)


def cmd(opcode, **words):
    out = [0] * 16
    out[0] = opcode
    for name, value in words.items():
        out[int(name[1:])] |= value & 0xFFFFFFFF
    return out


def nop():
    return cmd(OP_NOP)


def barrier(irq=False):
    return cmd(OP_BARRIER, w0=put(1 if irq else 0, 8, 8))


def config(prec):
    return cmd(OP_CONFIG, w1=put(prec, 7, 0))


def param(values):
    words = {"w%d" % (i + 1): v for i, v in enumerate(values)}
    return cmd(OP_PARAM, **words)


def loop(level, trip, pe_reduce=0, acc_reduce=0, a_inc=0, b_inc=0, a_off_inc=0, b_off_inc=0,
         row_inc=0, lane_off_inc=0, drain_inc=0, slot_inc=0, a_hold_inc=0, b_hold_inc=0,
         pe_inc=0, a_rows_tail=0, a_cols_tail=0, b_rows_tail=0, b_cols_tail=0, out_tail=0):
    return cmd(
        OP_LOOP,
        w0=put(level, 14, 12),
        w1=put(trip, 15, 0) | put(pe_reduce, 16, 16) | put(acc_reduce, 17, 17),
        w2=put(a_inc, 15, 0) | put(b_inc, 31, 16),
        w3=put(a_off_inc, 6, 0) | put(b_off_inc, 14, 8) | put(row_inc, 24, 16)
        | put(lane_off_inc, 28, 25),
        w4=put(drain_inc, 15, 0) | put(slot_inc, 17, 16) | put(a_hold_inc, 19, 18)
        | put(b_hold_inc, 21, 20) | put(pe_inc, 23, 22),
        w5=put(a_rows_tail, 4, 0) | put(a_cols_tail, 12, 5) | put(b_rows_tail, 17, 13)
        | put(b_cols_tail, 25, 18),
        w6=put(out_tail, 7, 0),
    )


def contract(mode=MODE_OS, preload=0, accumulate=0, drain=0, a_fmt=FMT_BF16, b_fmt=FMT_BF16,
             acc_fmt=FMT_FP32, drain_fmt=FMT_BF16, a_addr=0, b_addr=0, a_stride=0, b_stride=0,
             a_rows_log2=0, b_rows_log2=0, a_transpose=0, b_transpose=0, a_pattern=IDENTITY,
             b_pattern=IDENTITY, a_group=0, b_group=0, reduce=0, depth=1, a_offset=0,
             b_offset=0, row=0, lane_offset=0, drain_addr=0, drain_pitch=0, a_rows=1, a_cols=1,
             b_rows=1, b_cols=1, out_lanes=1, slot=0, a_hold=0, b_hold=0, pe_index=0,
             a_skip=0, b_skip=0, reduce_lanes=0, reduce_pos=0, pair=0, segments_log2=0,
             r0=(), r1=(), w0=(), w1=()):
    words = cmd(
        OP_CONTRACT,
        w0=put(mode, 13, 12) | put(preload, 16, 16) | put(accumulate, 17, 17) | put(drain, 18, 18)
        | put(a_fmt, 21, 19) | put(b_fmt, 24, 22) | put(acc_fmt, 27, 25) | put(drain_fmt, 30, 28),
        w1=put(a_addr, 15, 0) | put(b_addr, 31, 16),
        w2=put(a_stride, 15, 0) | put(b_stride, 31, 16),
        w3=put(a_rows_log2, 2, 0) | put(b_rows_log2, 5, 3) | put(a_transpose, 8, 6)
        | put(b_transpose, 11, 9) | put(a_pattern, 13, 12) | put(b_pattern, 15, 14)
        | put(a_group, 18, 16) | put(b_group, 21, 19) | put(reduce, 24, 22) | put(depth, 27, 25)
        | put(a_pattern >> 2, 28, 28) | put(b_pattern >> 2, 29, 29),
        w4=put(a_offset, 6, 0) | put(b_offset, 14, 8) | put(row, 24, 16) | put(lane_offset, 28, 25),
        w5=put(drain_addr, 15, 0) | put(drain_pitch, 31, 16),
        w6=put(a_rows, 4, 0) | put(a_cols, 12, 5) | put(b_rows, 17, 13) | put(b_cols, 25, 18)
        | put(a_skip, 28, 26) | put(b_skip, 31, 29),
        w7=put(out_lanes, 7, 0) | put(slot, 9, 8) | put(a_hold, 11, 10) | put(b_hold, 13, 12)
        | put(pe_index, 15, 14) | put(reduce_lanes, 18, 16) | put(reduce_pos, 21, 19)
        | put(pair, 22, 22) | put(segments_log2, 25, 23),
    )
    for position, region_words in ((8, r0), (10, r1), (12, w0), (14, w1)):
        if region_words:
            words[position], words[position + 1] = region_words
    return words


def dma(opcode, dram, umem, row_bytes, counts=(1, 1, 1), umem_strides=(0, 0, 0),
        dram_strides=(0, 0, 0), r0=(), w0=()):
    c1, c2, c3 = counts
    u1, u2, u3 = umem_strides
    d1, d2, d3 = dram_strides
    words = cmd(
        opcode,
        w1=dram & 0xFFFFFFFF,
        w2=put(dram >> 32, 7, 0) | put(umem, 31, 16),
        w3=put(row_bytes, 19, 0),
        w4=put(c1, 15, 0) | put(c2, 31, 16),
        w5=put(c3, 15, 0) | put(u1, 31, 16),
        w6=put(u2, 15, 0) | put(u3, 31, 16),
        w7=d1, w8=d2, w9=d3,
    )
    for position, pair in ((12, r0), (14, w0)):
        if pair:
            words[position], words[position + 1] = pair
    return words


def dma_rows(dram, umem, row_bytes, counts, umem_strides, dram_strides):
    """Every row of a DMA command as (DRAM address, word address)."""
    c1, c2, c3 = counts
    for i3 in range(c3):
        for i2 in range(c2):
            for i1 in range(c1):
                d = (dram + i1 * dram_strides[0] + i2 * dram_strides[1] + i3 * dram_strides[2])
                u = (umem + i1 * umem_strides[0] + i2 * umem_strides[1] + i3 * umem_strides[2])
                yield d % (1 << 40), u % UMEM_WORDS


def dma_auto(opcode, dram, umem, row_bytes, counts=(1, 1, 1), umem_strides=(0, 0, 0),
             dram_strides=(0, 0, 0)):
    """DMA command with bounding regions computed from its rows."""
    dram_lo, dram_hi, umem_words = None, None, set()
    words = (row_bytes + 15) // 16
    for d, u in dma_rows(dram, umem, row_bytes, counts, umem_strides, dram_strides):
        dram_lo = d if dram_lo is None else min(dram_lo, d)
        dram_hi = d + row_bytes if dram_hi is None else max(dram_hi, d + row_bytes)
        for w in range(words):
            umem_words.add((u + w) % UMEM_WORDS)
    lo, hi = min(umem_words), max(umem_words)
    if hi - lo + 1 > len(umem_words) * 4 and hi - lo > UMEM_WORDS // 2:
        # Wrapped at the top of the unified memory, so the region covers all of it
        umem_reg = umem_region(0, UMEM_WORDS)
    else:
        umem_reg = umem_region(lo, hi - lo + 1)
    dram_reg = dram_region(dram_lo, dram_hi - dram_lo)
    if opcode == OP_DMA_LOAD:
        return dma(opcode, dram, umem, row_bytes, counts, umem_strides, dram_strides,
                   r0=dram_reg, w0=umem_reg)
    return dma(opcode, dram, umem, row_bytes, counts, umem_strides, dram_strides,
               r0=umem_reg, w0=dram_reg)


def dma_load(*args, **kwargs):
    return dma_auto(OP_DMA_LOAD, *args, **kwargs)


def dma_store(*args, **kwargs):
    return dma_auto(OP_DMA_STORE, *args, **kwargs)


def command_bytes(words):
    return b"".join(int(w & 0xFFFFFFFF).to_bytes(4, "little") for w in words)


# Memories


class Dram:
    """Sparse byte memory. Bytes never written read as zero."""

    PAGE = 4096

    def __init__(self):
        self.pages = {}
        self.unknown = {}

    def _page(self, number):
        if number not in self.pages:
            self.pages[number] = np.zeros(self.PAGE, dtype=np.uint8)
            self.unknown[number] = np.zeros(self.PAGE, dtype=bool)
        return self.pages[number], self.unknown[number]

    def _spans(self, address, length):
        address %= 1 << 40
        while length > 0:
            page, offset = divmod(address, self.PAGE)
            size = min(length, self.PAGE - offset)
            yield page, offset, size
            address = (address + size) % (1 << 40)
            length -= size

    def read(self, address, length):
        data, unknown, done = np.zeros(length, np.uint8), np.zeros(length, bool), 0
        for page, offset, size in self._spans(address, length):
            d, u = self._page(page)
            data[done:done + size] = d[offset:offset + size]
            unknown[done:done + size] = u[offset:offset + size]
            done += size
        return data, unknown

    def write(self, address, data, unknown=None):
        data = np.asarray(data, dtype=np.uint8)
        done = 0
        for page, offset, size in self._spans(address, len(data)):
            d, u = self._page(page)
            d[offset:offset + size] = data[done:done + size]
            u[offset:offset + size] = False if unknown is None else unknown[done:done + size]
            done += size

    def forget(self, address, length):
        for page, offset, size in self._spans(address, length):
            self._page(page)[1][offset:offset + size] = True

    def copy(self):
        other = Dram()
        other.pages = {k: v.copy() for k, v in self.pages.items()}
        other.unknown = {k: v.copy() for k, v in self.unknown.items()}
        return other


class Umem:
    def __init__(self):
        self.data = np.zeros((UMEM_WORDS, 16), dtype=np.uint8)
        self.unknown = np.ones((UMEM_WORDS, 16), dtype=bool)
        self.touched = np.zeros(UMEM_WORDS, dtype=bool)

    def words(self, addresses):
        addresses = np.asarray(addresses) % UMEM_WORDS
        self.touched[addresses] = True
        return self.data[addresses], self.unknown[addresses]

    def write_word(self, address, data, unknown=None):
        address %= UMEM_WORDS
        self.touched[address] = True
        self.data[address] = data
        self.unknown[address] = False if unknown is None else unknown

    def bf16(self, address, count):
        """count BF16 values from a word address, low half of each word first."""
        words = (count + 7) // 8
        data, unknown = self.words(np.arange(address, address + words))
        values = data.reshape(-1).view(np.uint16)[:count]
        return values, unknown.reshape(-1, 2).any(axis=1)[:count]


# Decoded state


class Level:
    FIELDS = ("trip", "pe_reduce", "acc_reduce", "a_inc", "b_inc", "a_off_inc", "b_off_inc",
              "row_inc", "lane_off_inc", "drain_inc", "slot_inc", "a_hold_inc", "b_hold_inc",
              "pe_inc", "a_rows_tail", "a_cols_tail", "b_rows_tail", "b_cols_tail", "out_tail")

    def __init__(self, w=None):
        w = w or [0] * 16
        self.trip = field(w[1], 15, 0)
        self.pe_reduce = field(w[1], 16, 16)
        self.acc_reduce = field(w[1], 17, 17)
        self.a_inc = field(w[2], 15, 0)
        self.b_inc = field(w[2], 31, 16)
        self.a_off_inc = field(w[3], 6, 0)
        self.b_off_inc = field(w[3], 14, 8)
        self.row_inc = field(w[3], 24, 16)
        self.lane_off_inc = field(w[3], 28, 25)
        self.drain_inc = field(w[4], 15, 0)
        self.slot_inc = field(w[4], 17, 16)
        self.a_hold_inc = field(w[4], 19, 18)
        self.b_hold_inc = field(w[4], 21, 20)
        self.pe_inc = field(w[4], 23, 22)
        self.a_rows_tail = field(w[5], 4, 0)
        self.a_cols_tail = field(w[5], 12, 5)
        self.b_rows_tail = field(w[5], 17, 13)
        self.b_cols_tail = field(w[5], 25, 18)
        self.out_tail = field(w[6], 7, 0)


class Contract:
    def __init__(self, w):
        self.mode = field(w[0], 13, 12)
        self.preload = field(w[0], 16, 16)
        self.accumulate = field(w[0], 17, 17)
        self.drain = field(w[0], 18, 18)
        self.a_fmt = field(w[0], 21, 19)
        self.b_fmt = field(w[0], 24, 22)
        self.acc_fmt = field(w[0], 27, 25)
        self.drain_fmt = field(w[0], 30, 28)
        self.a_addr = field(w[1], 15, 0)
        self.b_addr = field(w[1], 31, 16)
        self.a_stride = field(w[2], 15, 0)
        self.b_stride = field(w[2], 31, 16)
        self.a_rows_log2 = field(w[3], 2, 0)
        self.b_rows_log2 = field(w[3], 5, 3)
        self.a_transpose = field(w[3], 8, 6)
        self.b_transpose = field(w[3], 11, 9)
        self.a_pattern = field(w[3], 13, 12) | (field(w[3], 28, 28) << 2)
        self.b_pattern = field(w[3], 15, 14) | (field(w[3], 29, 29) << 2)
        self.a_group = field(w[3], 18, 16)
        self.b_group = field(w[3], 21, 19)
        self.reduce = field(w[3], 24, 22)
        self.depth = field(w[3], 27, 25)
        self.a_offset = field(w[4], 6, 0)
        self.b_offset = field(w[4], 14, 8)
        self.row = field(w[4], 24, 16)
        self.lane_offset = field(w[4], 28, 25)
        self.drain_addr = field(w[5], 15, 0)
        self.drain_pitch = field(w[5], 31, 16)
        self.a_rows = field(w[6], 4, 0)
        self.a_cols = field(w[6], 12, 5)
        self.b_rows = field(w[6], 17, 13)
        self.b_cols = field(w[6], 25, 18)
        self.out_lanes = field(w[7], 7, 0)
        self.slot = field(w[7], 9, 8)
        self.a_hold = field(w[7], 11, 10)
        self.b_hold = field(w[7], 13, 12)
        self.pe_index = field(w[7], 15, 14)
        self.a_skip = field(w[6], 28, 26)
        self.b_skip = field(w[6], 31, 29)
        self.reduce_lanes = field(w[7], 18, 16)
        self.reduce_pos = field(w[7], 21, 19)
        self.pair = field(w[7], 22, 22)
        self.segments_log2 = field(w[7], 25, 23)
        # Reduction field, the engine group of w3 when w7 names none
        if self.reduce_lanes:
            self.g, self.p = self.reduce_lanes, self.reduce_pos
        else:
            self.g, self.p = self.reduce, 2
        self.regions = [decode_region(w[i], w[i + 1]) for i in (8, 10, 12, 14)]
        self.reads = self.regions[:2]
        self.writes = self.regions[2:]


class Dma:
    def __init__(self, w):
        self.opcode = field(w[0], 3, 0)
        self.dram = w[1] | (field(w[2], 7, 0) << 32)
        self.umem = field(w[2], 31, 16)
        self.row_bytes = field(w[3], 19, 0)
        self.counts = (field(w[4], 15, 0), field(w[4], 31, 16), field(w[5], 15, 0))
        self.umem_strides = (field(w[5], 31, 16), field(w[6], 15, 0), field(w[6], 31, 16))
        self.dram_strides = tuple(w[7:10])
        self.reads = [decode_region(w[12], w[13])]
        self.writes = [decode_region(w[14], w[15])]


def decode_ordered(words, resolve):
    """A scoreboard command with its reads and writes as regions."""
    op = field(words[0], 3, 0)
    if op == OP_CONTRACT:
        return Contract(words)
    if op == OP_VECTOR:
        return fnp_vector.Vector(words, resolve)
    return Dma(words)


def decode_region(low, high):
    space = field(high, 31, 30)
    length = field(high, 29, 8)
    base = low | (field(high, 7, 0) << 32)
    return (space, base // 16, length)


def regions_overlap(x, y):
    sx, bx, lx = x
    sy, by, ly = y
    if sx == SPACE_NONE or sy == SPACE_NONE or sx != sy:
        return False
    return bx < by + ly and by < bx + lx


def regions_conflict(earlier, later):
    """True when the later command must wait for the earlier one to retire."""
    for w in earlier.writes:
        for r in later.reads + later.writes:
            if regions_overlap(w, r):
                return True
    for r in earlier.reads:
        for w in later.writes:
            if regions_overlap(r, w):
                return True
    return False


def within(granules, space, regions):
    """Whether every granule lies in one of the regions of that space."""
    granules = np.unique(np.asarray(granules, dtype=np.int64))
    inside = np.zeros(len(granules), dtype=bool)
    for s, base, length in regions:
        if s == space and length:
            inside |= (granules >= base) & (granules < base + length)
    return bool(inside.all())


# Routing


def route_map(pattern, offset, group_log2, transpose_log2, lanes=LANES, skip_log2=0):
    """Held lane T(q(o)) for every output lane o."""
    o = np.arange(lanes)
    g = 1 << group_log2
    lanes_log2 = lanes.bit_length() - 1
    if pattern == IDENTITY:
        q = o
    elif pattern == BROADCAST:
        q = np.full(lanes, offset)
    elif pattern == ROW_MCAST:
        q = (offset & ~(g - 1)) | (o & (g - 1))
    elif pattern == COL_MCAST:
        q = (o & ~(g - 1)) | (offset & (g - 1))
    elif pattern == BAND:
        band = ((1 << skip_log2) - 1) << group_log2
        q = (o & ~band) | (offset & band)
    elif pattern == GRID:
        top = ((1 << skip_log2) - 1) << (lanes_log2 - skip_log2)
        q = (offset & top) | ((o >> (group_log2 + skip_log2)) << group_log2) | (o & (g - 1))
    else:
        raise ValueError("route pattern %d" % pattern)
    q = q % lanes
    if transpose_log2 == 0:
        return q
    rows = 1 << transpose_log2
    cols = lanes // rows
    r = q % rows
    c = q // rows
    return r * cols + c


class Model:
    """Architectural state and the effect of every command, in index order."""

    def __init__(self, num_engines=NUM_ENGINES):
        assert num_engines == NUM_ENGINES, "the model covers the full build only"
        self.dram = Dram()
        self.umem = Umem()
        self.acc = np.zeros((ACC_ROWS, LANES), dtype=np.float32)
        self.acc_unknown = np.ones((ACC_ROWS, LANES), dtype=bool)
        shape = (4, NUM_ENGINES, 4, 4)
        self.pe_acc = np.zeros(shape, dtype=np.float32)
        self.pe_acc_present = np.zeros(shape, dtype=bool)
        self.pe_acc_unknown = np.ones(shape, dtype=bool)
        self.stat = np.zeros(shape, dtype=np.float32)
        self.stat_present = np.zeros(shape, dtype=bool)
        self.stat_unknown = np.ones(shape, dtype=bool)
        self.injections = []
        self.dram_suspect = []
        self.contract_log = []
        self.vector_log = []
        self.reset()

    # Control state

    def reset(self):
        """Registers and decode state to their reset values. Memories keep their contents."""
        self.reg = dict(REG_RESET)
        self.levels = [Level() for _ in range(LOOP_LEVELS)]
        self.params = [0] * 15
        self.stopped = False
        self.nan_seen = False
        self.nan_index_set = False
        self.dma_fault_index = None
        self.outstanding = []

    def ring_address(self, index):
        base = (self.reg["RING_BASE_HI"] << 32) | self.reg["RING_BASE_LO"]
        return base + 64 * (index % self.reg["RING_SIZE"])

    def run_ring(self):
        """Fetch and execute from RING_TAIL up to RING_HEAD. Returns the commands run."""
        ran = []
        while self.reg["RING_TAIL"] != self.reg["RING_HEAD"] and not self.stopped:
            index = self.reg["RING_TAIL"]
            address = self.ring_address(index)
            fault = self.injected(address, 64, "R")
            if fault:
                # The failing burst starts at this index, which the case makes sure of
                self.error(ERR_FETCH_SLVERR if fault == 2 else ERR_FETCH_DECERR, index, index)
                break
            data, unknown = self.dram.read(address, 64)
            if unknown.any():
                raise CaseError("command %d fetched from undefined DRAM" % index)
            words = [int.from_bytes(data[4 * i:4 * i + 4].tobytes(), "little") for i in range(16)]
            self.reg["RING_TAIL"] = (index + 1) & 0xFFFFFFFF
            self.execute(index, words)
            ran.append(index)
            if self.dma_fault_index == index:
                self.check_blocked(index, words)
        return ran

    def check_blocked(self, index, words):
        """ERR_NEXT is index + 1 only when that command waits for the failing one."""
        following = (index + 1) & 0xFFFFFFFF
        if following == self.reg["RING_HEAD"]:
            return
        data, _ = self.dram.read(self.ring_address(following), 64)
        nxt = [int.from_bytes(data[4 * i:4 * i + 4].tobytes(), "little") for i in range(16)]
        op = field(nxt[0], 3, 0)
        if op not in SCOREBOARD_OPS:
            raise CaseError("command after the failing DMA command must be a dependent one")
        decoded = decode_ordered(nxt, self.resolve)
        if not regions_conflict(Dma(words), decoded):
            raise CaseError("command after the failing DMA command could issue early")

    # Assumed: ERR_NEXT equals ERR_INDEX for a decode fault, because every earlier command
    # issues and the faulty one does not. For a DMA fault it is the next index, which
    # check_blocked makes sure cannot have issued. A fetch fault gives the first index of
    # its burst for both.
    def error(self, code, index, next_index):
        if self.reg["ERR_CODE"] == 0:
            self.reg["ERR_CODE"] = code
            self.reg["ERR_INDEX"] = index
            self.reg["ERR_NEXT"] = next_index
        self.stopped = True
        self.reg["IRQ_STATUS"] |= IRQ_ERROR

    def injected(self, address, length, direction):
        for first, last, resp, kind in self.injections:
            if kind == direction and address <= last and first < address + length:
                return resp
        return 0

    # Decode

    def execute(self, index, w):
        opcode = field(w[0], 3, 0)
        code = self.illegal(opcode, w)
        if code:
            self.error(code, index, index)
            return
        if opcode == OP_LOOP:
            self.levels[field(w[0], 14, 12)] = Level(w)
        elif opcode == OP_PARAM:
            self.params = list(w[1:16])
        elif opcode == OP_CONFIG:
            self.reg["PREC"] = field(w[1], 7, 0)
        elif opcode == OP_CONTRACT:
            self.run_contract(index, Contract(w))
        elif opcode in (OP_DMA_LOAD, OP_DMA_STORE):
            self.run_dma(index, Dma(w))
        elif opcode == OP_VECTOR:
            self.run_vector(index, fnp_vector.Vector(w, self.resolve))
        elif opcode == OP_BARRIER:
            self.reg["BARRIER_INDEX"] = index
            self.reg["BARRIER_COUNT"] = (self.reg["BARRIER_COUNT"] + 1) & 0xFFFFFFFF
            if field(w[0], 8, 8):
                self.reg["IRQ_STATUS"] |= IRQ_BARRIER

    def resolve(self, fmt):
        if fmt >= FMT_ACT:
            return field(self.reg["PREC"], 2 * (fmt - FMT_ACT) + 1, 2 * (fmt - FMT_ACT))
        return fmt

    def illegal(self, opcode, w):
        """Error code of an illegal command, 0 when legal."""
        if opcode > OP_BARRIER:
            return ERR_ILLEGAL_OPCODE
        if opcode == OP_VECTOR:
            return fnp_vector.Vector(w, self.resolve).illegal()
        if opcode == OP_CONFIG:
            prec = field(w[1], 7, 0)
            # Assumed code: a reserved precision value is a format fault
            if any(field(prec, 2 * i + 1, 2 * i) == 3 for i in range(4)):
                return ERR_ILLEGAL_FORMAT
        if opcode == OP_LOOP:
            level = Level(w)
            if field(w[0], 14, 12) >= LOOP_LEVELS or level.trip == 0:
                return ERR_ILLEGAL_FIELD
            # Assumed: a tail is checked against the largest full value the field can have
            if (level.a_rows_tail > 16 or level.b_rows_tail > 16 or level.a_cols_tail > LANES
                    or level.b_cols_tail > LANES or level.out_tail > LANES):
                return ERR_ILLEGAL_FIELD
        if opcode == OP_CONTRACT:
            return self.illegal_contract(Contract(w))
        if opcode in (OP_DMA_LOAD, OP_DMA_STORE):
            d = Dma(w)
            if any(s != SPACE_NONE and length == 0 for s, _, length in d.reads + d.writes):
                return ERR_ILLEGAL_FIELD
            if d.row_bytes == 0 or 0 in d.counts:
                return ERR_ILLEGAL_FIELD
            if any(regions_overlap(r, x) for r in d.reads for x in d.writes):
                return ERR_REGION_OVERLAP
        return 0

    def illegal_contract(self, c):
        for fmt in (c.a_fmt, c.b_fmt, c.acc_fmt) + ((c.drain_fmt,) if c.drain else ()):
            if fmt == 3:
                return ERR_ILLEGAL_FORMAT
        if self.resolve(c.a_fmt) != FMT_BF16 or self.resolve(c.b_fmt) != FMT_BF16:
            return ERR_ILLEGAL_FORMAT
        if self.resolve(c.acc_fmt) != FMT_FP32:
            return ERR_ILLEGAL_FORMAT
        if c.drain and self.resolve(c.drain_fmt) not in (FMT_BF16, FMT_FP32):
            return ERR_ILLEGAL_FORMAT
        if c.mode == 3 or (c.preload and c.mode == MODE_OS):
            return ERR_ILLEGAL_FIELD
        if c.depth == 0 or c.depth > LOOP_LEVELS:
            return ERR_ILLEGAL_FIELD
        if c.a_rows_log2 > 4 or c.b_rows_log2 > 4:
            return ERR_ILLEGAL_FIELD
        if max(c.a_transpose, c.b_transpose, c.a_group, c.b_group) > LANES_LOG2:
            return ERR_ILLEGAL_FIELD
        for pattern, group, skip in ((c.a_pattern, c.a_group, c.a_skip),
                                     (c.b_pattern, c.b_group, c.b_skip)):
            if pattern > GRID:
                return ERR_ILLEGAL_FIELD
            if pattern in (BAND, GRID) and group + skip > LANES_LOG2:
                return ERR_ILLEGAL_FIELD
        if c.reduce > NUM_ENGINES.bit_length() - 1:
            return ERR_ILLEGAL_FIELD
        if c.reduce_lanes:
            if c.reduce:
                return ERR_ILLEGAL_FIELD
            if c.p not in (0, 2, LANES_LOG2 - c.g):
                return ERR_ILLEGAL_FIELD
        if c.p + c.g > LANES_LOG2:
            return ERR_ILLEGAL_FIELD
        for rows, cols, rows_log2 in ((c.a_rows, c.a_cols, c.a_rows_log2),
                                      (c.b_rows, c.b_cols, c.b_rows_log2)):
            if rows == 0 or rows > (1 << rows_log2) or cols == 0 or cols > (LANES >> rows_log2):
                return ERR_ILLEGAL_FIELD
        width = LANES >> (c.g + c.segments_log2)
        if c.out_lanes == 0 or c.out_lanes > width:
            return ERR_ILLEGAL_FIELD
        if 8 * c.lane_offset + ((1 << c.segments_log2) - 1) * width + c.out_lanes > LANES:
            return ERR_ILLEGAL_FIELD
        # Assumed: the whole-word and overlap rules of segments apply to commands with DRAIN
        if c.segments_log2 and c.drain:
            per_word = 4 if self.resolve(c.drain_fmt) == FMT_FP32 else 8
            if c.out_lanes % per_word or width % per_word:
                return ERR_ILLEGAL_FIELD
            spacing = c.drain_pitch * (PE_DIM if c.mode == MODE_OS else 1)
            words = c.out_lanes // per_word
            if spacing < words or ((1 << c.segments_log2) - 1) * spacing + words > UMEM_WORDS:
                return ERR_ILLEGAL_FIELD
        if c.pair:
            inner = self.levels[0]
            if (inner.trip != 2 or inner.pe_reduce or inner.acc_reduce or inner.out_tail
                    or inner.row_inc or inner.lane_off_inc or inner.drain_inc or c.g == 0
                    or c.mode == MODE_OS):
                return ERR_ILLEGAL_FIELD
        # Assumed: a region of length 0 is a field fault, and the lane-offset rule is
        # checked on the command's own lane offset, not on the stepped ones
        if any(s != SPACE_NONE and length == 0 for s, _, length in c.regions):
            return ERR_ILLEGAL_FIELD
        if any(regions_overlap(r, x) for r in c.reads for x in c.writes):
            return ERR_REGION_OVERLAP
        return 0

    # DMA

    def run_dma(self, index, d):
        words = (d.row_bytes + 15) // 16
        rows = list(dma_rows(d.dram, d.umem, d.row_bytes, d.counts, d.umem_strides,
                             d.dram_strides))
        dram_granules, umem_words = [], []
        for dram_address, word in rows:
            dram_granules.extend(range(dram_address // 16, (dram_address + d.row_bytes - 1) // 16 + 1))
            umem_words.extend((word + np.arange(words)) % UMEM_WORDS)
        load = d.opcode == OP_DMA_LOAD
        ok = (within(dram_granules, SPACE_DRAM, d.reads if load else d.writes)
              and within(umem_words, SPACE_UMEM, d.writes if load else d.reads))
        if not ok:
            raise CaseError("command %d moves data outside its regions" % index)

        certain = possible = 0
        direction = "R" if load else "W"
        for dram_address, _ in rows:
            certain = certain or self.injected(dram_address, d.row_bytes, direction)
            possible = possible or self.injected_page(dram_address, d.row_bytes, direction)
        if possible and not certain:
            raise CaseError("command %d may or may not see the injected response" % index)

        for dram_address, word in rows:
            if load:
                data, unknown = self.dram.read(dram_address, d.row_bytes)
                damaged = bool(self.injected_page(dram_address, d.row_bytes, "R"))
                padded = np.zeros(words * 16, np.uint8)
                padded_unknown = np.full(words * 16, damaged)
                padded[:d.row_bytes] = data
                padded_unknown[:d.row_bytes] |= unknown
                for w in range(words):
                    self.umem.write_word(word + w, padded[16 * w:16 * w + 16],
                                         padded_unknown[16 * w:16 * w + 16])
            else:
                data, unknown = self.umem.words(np.arange(word, word + words))
                data = data.reshape(-1)[:d.row_bytes]
                unknown = unknown.reshape(-1)[:d.row_bytes].copy()
                self.dram_suspect.append((dram_address, d.row_bytes))
                self.dram.write(dram_address, data, unknown)
                # A burst that touches the range drops its data, and it may span its page
                for page in range(dram_address & ~0xFFF, dram_address + d.row_bytes, 4096):
                    if self.injected(page, 4096, "W"):
                        lo = max(page, dram_address)
                        hi = min(page + 4095, dram_address + d.row_bytes - 1)
                        self.dram.forget(lo, hi - lo + 1)
        if certain:
            self.error(ERR_SLVERR if certain == 2 else ERR_DECERR, index, index + 1)
            self.dma_fault_index = index

    def injected_page(self, address, length, direction):
        """Response of a burst holding these bytes. Bursts never leave a 4 KiB page."""
        first = address & ~0xFFF
        last = (address + length - 1) | 0xFFF
        return self.injected(first, last - first + 1, direction)

    # Vector unit

    def run_vector(self, index, vec):
        stored_nan = fnp_vector.execute(self, vec)
        if stored_nan:
            self.note_nan(index)
        self.vector_log.append({"index": index, "op": vec.op, "accesses": vec.accesses(),
                                "nan": stored_nan})

    def note_nan(self, index):
        self.nan_seen = True
        if not self.nan_index_set:
            self.reg["NAN_INDEX"] = index
            self.nan_index_set = True
        self.reg["IRQ_STATUS"] |= IRQ_NAN

    # Contraction

    def steps(self, c):
        levels = self.levels[:c.depth]
        for index in itertools.product(*[range(level.trip) for level in reversed(levels)]):
            index = index[::-1]
            step = {
                "a_addr": c.a_addr, "b_addr": c.b_addr, "a_off": c.a_offset, "b_off": c.b_offset,
                "row": c.row, "lane_off": c.lane_offset, "drain": c.drain_addr, "slot": c.slot,
                "a_hold": c.a_hold, "b_hold": c.b_hold, "pe": c.pe_index,
                "a_rows": c.a_rows, "a_cols": c.a_cols, "b_rows": c.b_rows, "b_cols": c.b_cols,
                "out": c.out_lanes,
            }
            pe_first = pe_last = acc_first = acc_last = True
            for i, level in zip(index, levels):
                step["a_addr"] += i * level.a_inc
                step["b_addr"] += i * level.b_inc
                step["a_off"] += i * level.a_off_inc
                step["b_off"] += i * level.b_off_inc
                step["row"] += i * level.row_inc
                step["lane_off"] += i * level.lane_off_inc
                step["drain"] += i * level.drain_inc
                step["slot"] += i * level.slot_inc
                step["a_hold"] += i * level.a_hold_inc
                step["b_hold"] += i * level.b_hold_inc
                step["pe"] += i * level.pe_inc
                last = i == level.trip - 1
                if last:
                    for name, tail in (("a_rows", level.a_rows_tail), ("a_cols", level.a_cols_tail),
                                       ("b_rows", level.b_rows_tail), ("b_cols", level.b_cols_tail),
                                       ("out", level.out_tail)):
                        if tail:
                            step[name] = min(step[name], tail)
                if level.pe_reduce:
                    pe_first &= i == 0
                    pe_last &= last
                if level.acc_reduce:
                    acc_first &= i == 0
                    acc_last &= last
            step["a_addr"] %= UMEM_WORDS
            step["b_addr"] %= UMEM_WORDS
            step["a_off"] %= LANES
            step["b_off"] %= LANES
            step["row"] %= ACC_ROWS
            step["lane_off"] %= ACC_BANKS
            step["drain"] %= UMEM_WORDS
            for name in ("slot", "a_hold", "b_hold", "pe"):
                step[name] %= 4
            step.update(pe_first=pe_first, pe_last=pe_last, acc_first=acc_first,
                        acc_last=acc_last, inner=index[0])
            yield step

    def operand(self, c, step, side):
        """Routed lanes of one operand: values, present bits, undefined bits, words read."""
        rows_log2 = getattr(c, side + "_rows_log2")
        rows = 1 << rows_log2
        per_row = LANES // rows
        words_per_row = per_row // 8
        stride = getattr(c, side + "_stride")
        base = step[side + "_addr"]
        addresses = np.array([(base + r * stride + w) % UMEM_WORDS
                              for r in range(rows) for w in range(words_per_row)])
        data, unknown = self.umem.words(addresses)
        values = data.reshape(-1).view(np.uint16)
        unknown = unknown.reshape(-1, 2).any(axis=1)
        lane = np.arange(LANES)
        present = ((lane // per_row) < step[side + "_rows"]) & ((lane % per_row) < step[side + "_cols"])
        words_used = addresses[np.unique(lane[present] // 8)] if present.any() else addresses[:0]
        source = route_map(getattr(c, side + "_pattern"), step[side + "_off"],
                           getattr(c, side + "_group"), getattr(c, side + "_transpose"),
                           skip_log2=getattr(c, side + "_skip"))
        return (fn.bf16_bits_to_f32(values[source]), present[source], unknown[source], words_used)

    def run_contract(self, index, c):
        if BUILD_ENGINES < NUM_ENGINES:
            self.check_lanes(index, c)
        mode = c.mode
        touched_reads, acc_cells, drain_words = [], [], []
        log = {"index": index, "updates": 0, "nan": False, "steps": 0, "compute_steps": 0,
               "macs": 0}
        for step in self.steps(c):
            a, pa, ua, a_words = self.operand(c, step, "a")
            b, pb, ub, b_words = self.operand(c, step, "b")
            touched_reads.append(a_words)
            touched_reads.append(b_words)
            a, pa, ua = a.reshape(NUM_ENGINES, 4), pa.reshape(NUM_ENGINES, 4), ua.reshape(NUM_ENGINES, 4)
            b, pb, ub = b.reshape(NUM_ENGINES, 4), pb.reshape(NUM_ENGINES, 4), ub.reshape(NUM_ENGINES, 4)
            slot = step["slot"]
            updates = []
            log["steps"] += 1
            if mode == MODE_OS:
                prod = pa[:, :, None] & pb[:, None, :]
                log["compute_steps"] += 1
                log["macs"] += int(prod.sum())
                if (prod & (ua[:, :, None] | ub[:, None, :])).any():
                    raise CaseError("command %d multiplies undefined data" % index)
                av = np.broadcast_to(a[:, :, None], prod.shape)
                bv = np.broadcast_to(b[:, None, :], prod.shape)
                if step["pe_first"]:
                    old = np.full(prod.shape, -0.0, np.float32)
                    old_present = np.zeros(prod.shape, bool)
                else:
                    old = self.pe_acc[slot]
                    old_present = self.pe_acc_present[slot]
                    if (self.pe_acc_unknown[slot] & prod).any():
                        raise CaseError("command %d accumulates onto an undefined PE" % index)
                value, present = mac(av, bv, prod, old, old_present)
                self.pe_acc[slot] = value
                self.pe_acc_present[slot] = present
                if step["pe_first"]:
                    self.pe_acc_unknown[slot] = False
                if step["pe_last"]:
                    if self.pe_acc_unknown[slot].any():
                        raise CaseError("command %d ends a tile it never started" % index)
                    for i in range(4):
                        updates.append(((step["row"] + i) % ACC_ROWS,
                                        (step["drain"] + i * c.drain_pitch) % UMEM_WORDS,
                                        value[:, i, :].reshape(-1), present[:, i, :].reshape(-1)))
            elif c.preload:
                if mode == MODE_WS:
                    self.stat[slot][:, step["pe"], :] = b
                    self.stat_present[slot][:, step["pe"], :] = pb
                    self.stat_unknown[slot][:, step["pe"], :] = ub & pb
                else:
                    self.stat[slot][:, :, step["pe"]] = a
                    self.stat_present[slot][:, :, step["pe"]] = pa
                    self.stat_unknown[slot][:, :, step["pe"]] = ua & pa
            else:
                stat, stat_present = self.stat[slot], self.stat_present[slot]
                stat_unknown = self.stat_unknown[slot]
                if mode == MODE_WS:
                    # Column j sums over the PE rows i
                    xs = np.broadcast_to(a[:, :, None], stat.shape)
                    xp = np.broadcast_to(pa[:, :, None], stat.shape)
                    xu = np.broadcast_to(ua[:, :, None], stat.shape)
                    ys, yp, yu = stat, stat_present, stat_unknown
                else:
                    # Row i sums over the PE columns j, so the chain runs along axis 2
                    xs = np.swapaxes(stat, 1, 2)
                    xp = np.swapaxes(stat_present, 1, 2)
                    xu = np.swapaxes(stat_unknown, 1, 2)
                    ys = np.broadcast_to(b[:, :, None], stat.shape)
                    yp = np.broadcast_to(pb[:, :, None], stat.shape)
                    yu = np.broadcast_to(ub[:, :, None], stat.shape)
                defined_absent = (~xp & ~xu) | (~yp & ~yu)
                if ((xu | yu) & ~defined_absent).any():
                    raise CaseError("command %d multiplies undefined data" % index)
                total = np.full((NUM_ENGINES, 4), -0.0, np.float32)
                total_present = np.zeros((NUM_ENGINES, 4), bool)
                log["compute_steps"] += 1
                for k in range(4):
                    prod = xp[:, k, :] & yp[:, k, :]
                    log["macs"] += int(prod.sum())
                    total, total_present = mac(xs[:, k, :], ys[:, k, :], prod, total, total_present)
                updates.append((step["row"], step["drain"], total.reshape(-1),
                                total_present.reshape(-1)))
            reduced = []
            for row, drain_addr, vector, present in updates:
                lanes, lanes_present = reduce_lanes(vector, present, c.g, c.p)
                reduced.append((row, drain_addr, lanes, lanes_present))
            if c.pair and reduced:
                # The stage holds the first half of each pair and sends on the sum
                if step["inner"] == 0:
                    held = reduced
                    continue
                reduced = [(row, drain_addr, add_present(first[2], first[3], lanes, present),
                            first[3] | present)
                           for first, (row, drain_addr, lanes, present) in zip(held, reduced)]
            for row, drain_addr, lanes, present in reduced:
                cells, words = self.update(index, c, step, row, drain_addr, lanes, present, log)
                acc_cells.extend(cells)
                drain_words.extend(words)
        # Regions must cover every access, or the result would depend on timing
        reads = np.concatenate(touched_reads) if touched_reads else np.zeros(0, int)
        if not within(reads, SPACE_UMEM, c.reads + c.writes):
            raise CaseError("command %d reads outside its regions" % index)
        if acc_cells and not within(acc_cells, SPACE_ACC, c.writes):
            raise CaseError("command %d updates accumulation rows outside its regions" % index)
        if drain_words and not within(drain_words, SPACE_UMEM, c.writes):
            raise CaseError("command %d drains outside its regions" % index)
        self.contract_log.append(log)

    # Smaller builds

    def check_lanes(self, index, c):
        """A contraction that a build of BUILD_ENGINES computes as the full one does.

        Blocks of one row keep their lanes in every build, and routes with offsets and
        groups below the build's lanes pick the same lanes, so we take only those.
        """
        lanes = 4 * BUILD_ENGINES
        if (c.a_rows_log2 or c.b_rows_log2 or c.a_transpose or c.b_transpose or c.g
                or c.segments_log2 or c.pair or max(c.a_pattern, c.b_pattern) > COL_MCAST
                or max(1 << c.a_group, 1 << c.b_group) > lanes):
            raise CaseError("command %d has blocks or routes of the full build only" % index)
        for step in self.steps(c):
            if (max(step["a_off"], step["b_off"]) >= lanes
                    or max(step["a_cols"], step["b_cols"]) > lanes
                    or 8 * step["lane_off"] + step["out"] > lanes):
                raise CaseError("command %d needs more than %d lanes" % (index, lanes))

    def check_build(self):
        """Refuse a case whose unified-memory words meet once the addresses above the
        memory of BUILD_ENGINES alias onto it."""
        size = BUILD_ENGINES * UMEM_BANK_WORDS
        used = np.flatnonzero(self.umem.touched)
        _, first, counts = np.unique(used % size, return_index=True, return_counts=True)
        if (counts > 1).any():
            word = used[first[counts > 1][0]]
            raise CaseError("word %04x meets another word of the case in a build of %d words"
                            % (word, size))

    def update(self, index, c, step, row, drain_addr, vector, present, log):
        out = step["out"]
        width = LANES >> (c.g + c.segments_log2)
        segments = 1 << c.segments_log2
        spacing = c.drain_pitch * (PE_DIM if c.mode == MODE_OS else 1)
        first_lane = 8 * step["lane_off"]
        if first_lane + (segments - 1) * width + out > LANES:
            raise CaseError("command %d puts output lanes beyond the row" % index)
        source = (np.arange(segments)[:, None] * width + np.arange(out)).reshape(-1)
        lanes = first_lane + source
        values, present = vector[source], present[source]
        overwrite = step["acc_first"] and not c.accumulate
        target = lanes[present]
        if not overwrite and self.acc_unknown[row, target].any():
            raise CaseError("command %d accumulates onto undefined rows" % index)
        if overwrite:
            self.acc[row, target] = values[present]
        else:
            self.acc[row, target] = fn.fp32_add(self.acc[row, target], values[present])
        self.acc_unknown[row, target] = False
        log["updates"] += 1
        cells = [row * 32 + lane // 4 for lane in target]
        words = []
        # Assumed: the present bits of a drain are those of the update that triggers it.
        # Cases keep the present lanes of a row equal in all its updates, so a design
        # that keeps present bits in the accumulation memory gives the same words.
        if c.drain and step["acc_last"]:
            if self.acc_unknown[row, lanes[present]].any():
                raise CaseError("command %d drains undefined lanes" % index)
            fp32 = self.resolve(c.drain_fmt) == FMT_FP32
            per_word = 4 if fp32 else 8
            drained = np.where(present, self.acc[row, lanes], np.float32(0.0)).astype(np.float32)
            if np.isnan(drained[present]).any():
                log["nan"] = True
                self.note_nan(index)
            for s in range(segments):
                seg_values = drained[s * out:(s + 1) * out]
                seg_present = present[s * out:(s + 1) * out]
                base = drain_addr + s * spacing
                for w in range((out + per_word - 1) // per_word):
                    lo, hi = w * per_word, min(out, (w + 1) * per_word)
                    if not seg_present[lo:hi].any():
                        continue
                    chunk = np.zeros(per_word, np.float32)
                    chunk[:hi - lo] = seg_values[lo:hi]
                    if fp32:
                        data = fn.canonical(chunk).view(np.uint8)
                    else:
                        data = fn.fp32_to_bf16_bits(chunk).view(np.uint8)
                    address = (base + w) % UMEM_WORDS
                    self.umem.write_word(address, data)
                    words.append(address)
        return cells, words


def mac(a, b, product_present, old, old_present):
    """RN(old + a * b) per lane with present bits."""
    fresh = fn.fp32_mul_add(a, b, np.where(old_present, old, np.float32(-0.0)))
    value = np.where(product_present, fresh, old).astype(np.float32)
    return value, product_present | old_present


def reduce_lanes(vector, present, g, p=2):
    """Sum the lanes that differ in bits [p, p + g), highest bit first, lower plus upper.

    Lane (h, r, l) goes to output lane h * 2**p + l. The old engine groups are p = 2.
    """
    v = vector.reshape(-1, 1 << g, 1 << p)
    s = present.reshape(-1, 1 << g, 1 << p)
    while v.shape[1] > 1:
        half = v.shape[1] // 2
        lo, hi = v[:, :half], v[:, half:]
        lo_p, hi_p = s[:, :half], s[:, half:]
        v = add_present(lo, lo_p, hi, hi_p)
        s = lo_p | hi_p
    return v.reshape(-1), s.reshape(-1)


def add_present(x, x_present, y, y_present):
    """x + y with present bits: one absent operand gives the other bit for bit."""
    both = fn.fp32_add(x, y)
    return np.where(x_present & y_present, both, np.where(x_present, x, y)).astype(np.float32)


# Imported last, because the vector unit's module reads this one's constants
import fnp_vector  # noqa: E402
