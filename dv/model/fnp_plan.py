"""Command lists for contractions in the three dataflow modes, and their checks."""

import math

import numpy as np

import fnp_model as fm
import fnp_numerics as fn
import fnp_tiling as ft


def ceil_div(x, y):
    return -(-x // y)


class Matrix:
    """A BF16 matrix stored row by row in the unified memory, rows at a pitch in words."""

    def __init__(self, values, base, pitch=None, alloc_rows=None):
        self.values = np.asarray(values, dtype=np.uint16)
        self.rows, self.cols = self.values.shape
        self.base = base
        self.pitch = pitch or ceil_div(self.cols, 8)
        self.alloc_rows = max(alloc_rows or self.rows, self.rows)
        assert self.pitch >= ceil_div(self.cols, 8)

    @property
    def words(self):
        # Block fetches may reach 16 words past the last padded row
        return self.alloc_rows * self.pitch + 16

    def region(self):
        return fm.umem_region(self.base, self.words)

    def as_float(self):
        return fn.bf16_bits_to_f32(self.values).astype(np.float64)


class Layout:
    """Places matrices: a garbage background load, then the matrix rows."""

    def __init__(self, session, dram_base, umem_base=0x0400, garbage="finite"):
        self.session = session
        self.dram = dram_base
        self.umem = umem_base
        self.garbage = garbage

    def take_dram(self, length):
        address = self.dram
        self.dram += (length + 0xFF) & ~0xFF
        return address

    def take_umem(self, words):
        address = self.umem
        self.umem += (words + 15) & ~15
        return address

    def background(self, count):
        rng = self.session.rng
        if self.garbage == "nan":
            choices = np.array([0x7FC0, 0xFFC1, 0x7F80, 0xFF80, 0x7F7F], dtype=np.uint16)
            return rng.choice(choices, count)
        return fn.bf16_from_float(rng.uniform(-4, 4, count))

    def matrix(self, values, pitch=None, alloc_rows=None):
        """Load commands for one matrix and its Matrix handle."""
        values = np.asarray(values, dtype=np.uint16)
        rows, cols = values.shape
        m = Matrix(values, 0, pitch, alloc_rows)
        m.base = self.take_umem(m.words)
        back = self.take_dram(m.words * 16)
        self.session.place_bf16(back, self.background(m.words * 8))
        data = self.take_dram(values.size * 2)
        self.session.place_bf16(data, values.reshape(-1))
        commands = [
            fm.dma_load(back, m.base, m.words * 16),
            fm.dma_load(data, m.base, cols * 2, counts=(rows, 1, 1), umem_strides=(m.pitch, 0, 0),
                        dram_strides=(cols * 2, 0, 0)),
        ]
        return m, commands

    def output(self, rows, cols, fp32, pitch=None):
        per_word = 4 if fp32 else 8
        m = Matrix(np.zeros((rows, cols), np.uint16), 0, pitch or ceil_div(cols, per_word) + 1)
        m.cols_stored = cols
        m.per_word = per_word
        m.base = self.take_umem(m.words)
        back = self.take_dram(m.words * 16)
        self.session.place_bf16(back, self.background(m.words * 8))
        return m, [fm.dma_load(back, m.base, m.words * 16)]

    def store(self, m, dram=None):
        """Store a whole output area, padding words included, so stray drains show."""
        length = m.words * 16
        address = dram if dram is not None else self.take_dram(length + 64) + 32
        return fm.dma_store(address, m.base, length)


def random_bf16(rng, shape, scale=1.0):
    return fn.bf16_from_float(rng.standard_normal(shape) * scale)


class Plan:
    """One contraction C = A B (+ C) in the commands and its numeric check."""

    def __init__(self, a, b, c, mode, a_layout, b_layout, reduce, fp32, row0, accumulate=False):
        self.a, self.b, self.c = a, b, c
        self.mode, self.a_layout, self.b_layout = mode, a_layout, b_layout
        self.reduce, self.fp32, self.row0 = reduce, fp32, row0
        self.accumulate = accumulate
        self.commands = []
        self.acc_map = None
        self.k_len = None
        self.expected = None

    def check(self, model):
        """Normwise relative error of the FP32 results against float64, within K * 2**-24."""
        rows, lanes = self.acc_map
        got = model.acc[rows, lanes].astype(np.float64)
        if model.acc_unknown[rows, lanes].any():
            raise fm.CaseError("contraction result missing from the accumulation memory")
        exact = self.expected
        error = np.linalg.norm(got - exact) / max(np.linalg.norm(exact), 1e-300)
        bound = self.k_len * 2.0 ** -24
        if not error <= bound:
            raise fm.CaseError("contraction error %.3g above %.3g" % (error, bound))

        # The drained copy must match the accumulation memory
        outer, inner = rows.shape
        fp32 = self.c.per_word == 4
        for o in range(outer):
            data, unknown = model.umem.words(np.arange(self.c.base + o * self.c.pitch,
                                                       self.c.base + o * self.c.pitch
                                                       + ceil_div(inner, self.c.per_word)))
            if unknown.any():
                raise fm.CaseError("drained row %d missing" % o)
            acc = model.acc[rows[o], lanes[o]]
            if fp32:
                seen = data.reshape(-1).view(np.uint32)[:inner]
                want = fn.canonical(acc).view(np.uint32)
            else:
                seen = data.reshape(-1).view(np.uint16)[:inner]
                want = fn.fp32_to_bf16_bits(acc)
            if not np.array_equal(seen, want):
                raise fm.CaseError("drained row %d differs from the accumulation memory" % o)
        return error


def matmul_inputs(a_mat, a_layout, b_mat, b_layout):
    """A as M x K and B as K x N in float64, whatever their stored layout."""
    a = a_mat.as_float()
    b = b_mat.as_float()
    if a_layout == "km":
        a = a.T
    if b_layout == "nk":
        b = b.T
    return a, b


def contract_words(mode, c, fp32, **kw):
    fmt = fm.FMT_FP32 if fp32 else fm.FMT_BF16
    return fm.contract(mode=mode, drain_fmt=kw.pop("drain_fmt", fmt), **kw)


def acc_rows_region(row0, rows):
    return fm.acc_region(row0, rows)


# Output-stationary


def plan_os(a, a_layout, b, b_layout, c, row0=0, reduce=0, fp32=False, accumulate=False):
    """OS contraction. A is 'km' or 'mk', B is 'kn' or 'nk'."""
    am, bm = matmul_inputs(a, a_layout, b, b_layout)
    M, K = am.shape
    N = bm.shape[1]
    plan = Plan(a, b, c, fm.MODE_OS, a_layout, b_layout, reduce, fp32, row0, accumulate)
    plan.k_len = K
    levels = []
    cw = dict(a_addr=a.base, b_addr=b.base, a_stride=a.pitch, b_stride=b.pitch, row=row0,
              drain=1, drain_addr=c.base, drain_pitch=c.pitch, accumulate=int(accumulate))
    if reduce:
        assert a_layout == "mk" and b_layout == "nk" and N <= 4 and M <= 16
        g = 1 << reduce
        group = 4 * g
        chunks = 32 // g
        cw.update(a_rows_log2=2, b_rows_log2=2, a_transpose=2, b_transpose=2,
                  a_pattern=fm.ROW_MCAST, b_pattern=fm.ROW_MCAST,
                  a_group=group.bit_length() - 1, b_group=group.bit_length() - 1,
                  a_rows=min(M, 4), a_cols=min(K, 32), b_rows=N, b_cols=min(K, 32),
                  out_lanes=N, reduce=reduce)
        tiles = ceil_div(M, 4)
        levels.append(fm.loop(0, tiles, slot_inc=1, a_inc=4 * a.pitch, row_inc=4,
                              drain_inc=4 * c.pitch, a_rows_tail=M % 4))
        levels.append(fm.loop(1, chunks, pe_reduce=1, a_off_inc=group, b_off_inc=group))
        levels.append(fm.loop(2, ceil_div(K, 32), pe_reduce=1, a_inc=4, b_inc=4,
                              a_cols_tail=K % 32, b_cols_tail=K % 32))
        rows = np.array([[row0 + m for _ in range(N)] for m in range(M)])
        lanes = np.array([[n for n in range(N)] for _ in range(M)])
    else:
        k_last = a_layout == "mk" or b_layout == "nk"
        kr = min(K, 8) if k_last else K
        kb = ceil_div(K, 8) if k_last else 1
        k_tail = K % 8 if (k_last and K > 8) else 0
        level0 = dict(slot_inc=1, row_inc=4, drain_inc=4 * c.pitch)
        kr_level = dict(pe_reduce=1)
        kb_level = dict(pe_reduce=1)
        mt_level = dict(row_inc=16, drain_inc=16 * c.pitch)
        nt_level = {}
        if a_layout == "km":
            assert M <= 128
            cw.update(a_rows_log2=0, a_pattern=fm.ROW_MCAST, a_group=2, a_rows=1, a_cols=M)
            level0["a_off_inc"] = 4
            mt_level["a_off_inc"] = 16
            kr_level["a_inc"] = a.pitch
            kb_level["a_inc"] = 8 * a.pitch
        else:
            cw.update(a_rows_log2=4, a_transpose=4, a_pattern=fm.ROW_MCAST, a_group=2,
                      a_rows=min(M, 16), a_cols=kr)
            level0["a_off_inc"] = 4
            kr_level["a_off_inc"] = 16
            kb_level["a_inc"] = 1
            kb_level["a_cols_tail"] = k_tail
            mt_level["a_inc"] = 16 * a.pitch
            mt_level["a_rows_tail"] = M % 16 if M > 16 else 0
        if b_layout == "kn":
            assert N <= 128
            cw.update(b_rows_log2=0, b_pattern=fm.IDENTITY, b_rows=1, b_cols=N, out_lanes=N)
            kr_level["b_inc"] = b.pitch
            kb_level["b_inc"] = 8 * b.pitch
            n_tiles = 1
        else:
            cw.update(b_rows_log2=4, b_transpose=4, b_pattern=fm.ROW_MCAST, b_group=4,
                      b_rows=min(N, 16), b_cols=kr, out_lanes=min(N, 16))
            kr_level["b_off_inc"] = 16
            kb_level["b_inc"] = 1
            kb_level["b_cols_tail"] = k_tail
            n_tiles = ceil_div(N, 16)
            nt_level = dict(b_inc=16 * b.pitch, lane_off_inc=2, drain_inc=16 // c.per_word,
                            b_rows_tail=N % 16 if N > 16 else 0,
                            out_tail=N % 16 if N > 16 else 0)
        m_tiles = ceil_div(M, 16)
        trips = [(min(4, ceil_div(M, 4)), level0), (kr, kr_level)]
        if kb > 1:
            trips.append((kb, kb_level))
        if m_tiles > 1:
            trips.append((m_tiles, mt_level))
        if n_tiles > 1:
            trips.append((n_tiles, nt_level))
        for level, (trip, kw) in enumerate(trips):
            levels.append(fm.loop(level, trip, **kw))
        rows = np.array([[row0 + m for _ in range(N)] for m in range(M)])
        lanes = np.array([[n for n in range(N)] for _ in range(M)])
    cw["depth"] = len(levels)
    acc_rows = 16 * ceil_div(M, 16)
    cw.update(r0=a.region(), r1=b.region(), w0=acc_rows_region(row0, acc_rows), w1=c.region())
    plan.commands = levels + [contract_words(fm.MODE_OS, c, fp32, **cw)]
    plan.acc_map = (rows, lanes)
    plan.expected = am @ bm
    return plan


# Weight- and input-stationary


def plan_stationary(mode, a, a_layout, b, b_layout, c, row0=0, reduce=0, fp32=False):
    """WS (B held) or IS (A held) contraction, in passes of up to four slots."""
    am, bm = matmul_inputs(a, a_layout, b, b_layout)
    M, K = am.shape
    N = bm.shape[1]
    plan = Plan(a, b, c, mode, a_layout, b_layout, reduce, fp32, row0)
    plan.k_len = K
    ws = mode == fm.MODE_WS
    # The held operand and the streamed one, in the names of the WS case
    held, held_layout = (b, b_layout) if ws else (a, a_layout)
    stream, stream_layout = (a, a_layout) if ws else (b, b_layout)
    held_k_last = held_layout in ("nk", "mk")
    stream_k_last = stream_layout in ("mk", "nk")
    outer = M if ws else N
    inner = N if ws else M
    hs, ss = ("b", "a") if ws else ("a", "b")
    commands = []
    regions = dict(r0=a.region(), r1=b.region())
    if reduce == 0:
        per_pass = 16
        passes = ceil_div(K, per_pass)
        for p in range(passes):
            k0 = p * per_pass
            chunks = min(4, ceil_div(K - k0, 4))
            # Preload: PE row (WS) or column (IS) p of slot c gets k = k0 + 4c + p
            pre = dict(slot=0, pe_index=0)
            pre[hs + "_stride"] = held.pitch
            pe_level, slot_levels = {"pe_inc": 1}, []
            if not held_k_last:
                assert inner <= 128
                pre.update({hs + "_addr": held.base + k0 * held.pitch, hs + "_rows_log2": 0,
                            hs + "_pattern": fm.IDENTITY, hs + "_rows": 1, hs + "_cols": inner})
                pe_level[hs + "_inc"] = held.pitch
                slot_levels.append((chunks, {"slot_inc": 1, hs + "_inc": 4 * held.pitch}))
            else:
                assert inner <= 16
                pre.update({hs + "_addr": held.base + k0 // 8, hs + "_rows_log2": 4,
                            hs + "_transpose": 4, hs + "_pattern": fm.ROW_MCAST,
                            hs + "_group": 4, hs + "_rows": inner, hs + "_cols": 8})
                pe_level[hs + "_off_inc"] = 16
                if chunks > 1:
                    slot_levels.append((2, {"slot_inc": 1, hs + "_off_inc": 64}))
                if chunks > 2:
                    slot_levels.append((2, {"slot_inc": 2, hs + "_inc": 1}))
            other = "a" if hs == "b" else "b"
            pre.update({other + "_addr": held.base, other + "_rows": 1, other + "_cols": 1})
            loops = [fm.loop(0, 4, **pe_level)]
            for level, (trip, kw) in enumerate(slot_levels):
                loops.append(fm.loop(level + 1, trip, **kw))
            commands += loops + [fm.contract(mode=mode, preload=1, depth=len(loops),
                                             r0=held.region(), **pre)]

            # Compute: one update per streamed row, summed over the slots
            cw = dict(row=row0, drain=int(p == passes - 1), drain_addr=c.base, slot=0,
                      accumulate=int(p > 0), out_lanes=inner, **regions)
            cw[ss + "_stride"] = stream.pitch
            cw.update({hs + "_addr": held.base, hs + "_rows": 1, hs + "_cols": 1})
            slot_level = {"slot_inc": 1, "acc_reduce": 1}
            outer_levels = []
            if stream_k_last:
                cw.update({ss + "_addr": stream.base + k0 // 8, ss + "_rows_log2": 0,
                           ss + "_pattern": fm.ROW_MCAST, ss + "_group": 2, ss + "_rows": 1,
                           ss + "_cols": min(128, K - k0)})
                slot_level[ss + "_off_inc"] = 4
                outer_levels.append((outer, {ss + "_inc": stream.pitch, "row_inc": 1,
                                             "drain_inc": c.pitch}))
            else:
                cw.update({ss + "_addr": stream.base + k0 * stream.pitch, ss + "_rows_log2": 4,
                           ss + "_transpose": 4, ss + "_pattern": fm.ROW_MCAST, ss + "_group": 2,
                           ss + "_rows": min(16, K - k0), ss + "_cols": 8})
                slot_level[ss + "_off_inc"] = 4
                tail = outer % 8 if outer > 8 else 0
                outer_levels.append((min(outer, 8), {ss + "_off_inc": 16, "row_inc": 1,
                                                     "drain_inc": c.pitch}))
                if outer > 8:
                    outer_levels.append((ceil_div(outer, 8), {ss + "_inc": 1, "row_inc": 8,
                                                              "drain_inc": 8 * c.pitch,
                                                              ss + "_cols_tail": tail}))
                if outer <= 8:
                    cw[ss + "_cols"] = outer
            loops = [fm.loop(0, chunks, **slot_level)]
            for level, (trip, kw) in enumerate(outer_levels):
                loops.append(fm.loop(level + 1, trip, **kw))
            cw["depth"] = len(loops)
            cw["w0"] = acc_rows_region(row0, outer_padded(outer, stream_k_last))
            cw["w1"] = c.region()
            commands += loops + [contract_words(mode, c, fp32, **cw)]
        rows = np.array([[row0 + o for _ in range(inner)] for o in range(outer)])
        lanes = np.array([[i for i in range(inner)] for _ in range(outer)])
    else:
        assert reduce == 5 and held_k_last and stream_k_last and fp32
        per_pass = 128
        passes = ceil_div(K, per_pass)
        tiles = ceil_div(inner, 4)
        assert tiles <= 4
        for p in range(passes):
            k0 = p * per_pass
            pre = {hs + "_addr": held.base + k0 // 8, hs + "_stride": held.pitch,
                   hs + "_rows_log2": 2, hs + "_transpose": 2, hs + "_pattern": fm.IDENTITY,
                   hs + "_rows": min(4, inner), hs + "_cols": 32}
            other = "a" if hs == "b" else "b"
            pre.update({other + "_addr": held.base, other + "_rows": 1, other + "_cols": 1})
            loops = [fm.loop(0, 4, pe_inc=1, **{hs + "_inc": 4}),
                     fm.loop(1, tiles, slot_inc=1, **{hs + "_inc": 4 * held.pitch,
                                                      hs + "_rows_tail": inner % 4})]
            commands += loops + [fm.contract(mode=mode, preload=1, depth=2, r0=held.region(),
                                             **pre)]
            cw = dict(row=row0, drain=int(p == passes - 1), drain_addr=c.base, slot=0,
                      accumulate=int(p > 0), out_lanes=min(4, inner), reduce=5, **regions)
            cw.update({ss + "_addr": stream.base + k0 // 8, ss + "_stride": stream.pitch,
                       ss + "_rows_log2": 0, ss + "_transpose": 2, ss + "_pattern": fm.IDENTITY,
                       ss + "_rows": 1, ss + "_cols": min(128, K - k0)})
            cw.update({hs + "_addr": held.base, hs + "_rows": 1, hs + "_cols": 1})
            loops = [fm.loop(0, tiles, slot_inc=1, row_inc=1, drain_inc=1, out_tail=inner % 4),
                     fm.loop(1, outer, row_inc=tiles, drain_inc=c.pitch,
                             **{ss + "_inc": stream.pitch})]
            cw.update(depth=2, w0=acc_rows_region(row0, outer * tiles), w1=c.region())
            commands += loops + [contract_words(mode, c, fp32, **cw)]
        rows = np.array([[row0 + o * tiles + i // 4 for i in range(inner)] for o in range(outer)])
        lanes = np.array([[i % 4 for i in range(inner)] for _ in range(outer)])
    plan.commands = commands
    plan.acc_map = (rows, lanes)
    plan.expected = am @ bm if ws else (am @ bm).T
    return plan


def outer_padded(outer, k_last_stream):
    return outer if k_last_stream else 8 * ceil_div(outer, 8)


def view(parent, row0=0, col0=0, rows=None, cols=None):
    """Part of a stored matrix. Its region stays the whole parent, so that drains into one
    part never look like an overlap with the inputs of the same command."""
    rows = parent.rows - row0 if rows is None else rows
    cols = parent.cols - col0 if cols is None else cols
    per_word = getattr(parent, "per_word", 8)
    assert col0 % per_word == 0
    part = Matrix(parent.values[row0:row0 + rows, col0:col0 + cols], 0, parent.pitch, rows)
    part.base = parent.base + row0 * parent.pitch + col0 // per_word
    part.per_word = per_word
    part.region = parent.region
    return part


def plan_os_chunked(a, a_layout, b, b_layout, c, acc_rows=None):
    """OS contractions of 4 x 4 engine blocks alike, over parts small enough for one
    command each."""
    am, bm = matmul_inputs(a, a_layout, b, b_layout)
    M, N = am.shape[0], bm.shape[1]
    m_step = fm.ACC_ROWS if a_layout == "mk" else 128
    acc_rows = acc_rows or AccRows()
    commands = []
    for m0 in range(0, M, m_step):
        mm = min(m_step, M - m0)
        a_part = view(a, row0=m0, rows=mm) if a_layout == "mk" else view(a, col0=m0, cols=mm)
        for n0 in range(0, N, 128):
            nn = min(128, N - n0)
            b_part = view(b, col0=n0, cols=nn) if b_layout == "kn" else view(b, row0=n0, rows=nn)
            c_part = view(c, row0=m0, rows=mm, col0=n0, cols=nn)
            row0 = acc_rows.take(16 * ceil_div(mm, 16))
            plan = plan_os(a_part, a_layout, b_part, b_layout, c_part, row0=row0)
            commands += plan.commands
    return commands


# Tiled output-stationary plans
#
# The planning model gives each step its engine grid (Er x Ec x Ek), engine field order,
# block rows, routes and slot tiling, and we turn that into LOOP and CONTRACT commands.
# Inside a held block the source lane of a value is k_local * OW + outer_local, where the
# block spans OW values of the output dimension and KW values of k. The route offset holds
# the position of the step's first value in the block, so a walk along M, N or k moves
# the offset while it stays in the block and the block address once it leaves it.


class AccRows:
    """Hands out accumulation rows in turn, so that consecutive commands seldom share rows."""

    def __init__(self):
        self.next = 0

    def take(self, rows):
        if self.next + rows > fm.ACC_ROWS:
            self.next = 0
        row = self.next
        self.next += rows
        return row


MODULI = dict(row_inc=fm.ACC_ROWS, slot_inc=ft.SLOTS)
MAX_DEPTH = 6
# Base fields of a CONTRACT, with the level increment that moves each
SPLIT_FIELDS = (("a_addr", "a_inc", fm.UMEM_WORDS), ("b_addr", "b_inc", fm.UMEM_WORDS),
                ("a_offset", "a_off_inc", fm.LANES), ("b_offset", "b_off_inc", fm.LANES),
                ("drain_addr", "drain_inc", fm.UMEM_WORDS), ("slot", "slot_inc", ft.SLOTS))
PATTERNS = {"identity": fm.IDENTITY, "broadcast": fm.BROADCAST, "row multicast": fm.ROW_MCAST,
            "column multicast": fm.COL_MCAST, "band": fm.BAND, "grid": fm.GRID}


class TiledOperand:
    """One stored operand of a step, with the block shape and route of its plan."""

    def __init__(self, side, matrix, k_last, outer_len, k_len, rows, pattern):
        self.side, self.matrix, self.k_last = side, matrix, k_last
        self.outer_len, self.k_len = outer_len, k_len
        self.rows = rows
        self.rows_log2 = rows.bit_length() - 1
        self.outer_width = rows if k_last else fm.LANES // rows
        self.k_width = fm.LANES // self.outer_width
        self.pattern = PATTERNS[pattern[0]]
        self.group = pattern[1] if len(pattern) > 1 else 0
        self.skip = pattern[2] if len(pattern) > 2 else 0

    def block_words(self, axis):
        """Address distance of the next block along the output dimension or along k."""
        pitch = self.matrix.pitch
        if axis == "outer":
            return self.outer_width * pitch if self.k_last else self.outer_width // 8
        return self.k_width // 8 if self.k_last else self.k_width * pitch

    def width(self, axis):
        return self.outer_width if axis == "outer" else self.k_width

    def scale(self, axis):
        return 1 if axis == "outer" else self.outer_width

    def start(self, outer, k):
        """Block address and route offset of the step whose values start at (outer, k)."""
        outer_block = outer - outer % self.outer_width
        k_block = k - k % self.k_width
        if self.k_last:
            address = self.matrix.base + outer_block * self.matrix.pitch + k_block // 8
        else:
            address = self.matrix.base + k_block * self.matrix.pitch + outer_block // 8
        offset = (k - k_block) * self.outer_width + (outer - outer_block)
        return address % fm.UMEM_WORDS, offset

    def valid(self):
        """Valid rows and columns. Every plan of the layer fills its blocks, or has one."""
        for length, width in ((self.outer_len, self.outer_width), (self.k_len, self.k_width)):
            if length % width and length > width:
                raise ValueError("%s needs a tail of %d in blocks of %d" % (
                    self.side, length % width, width))
        outer = min(self.outer_width, self.outer_len)
        k = min(self.k_width, self.k_len)
        return (outer, k) if self.k_last else (k, outer)

    def fields(self):
        rows, cols = self.valid()
        s = self.side
        return {s + "_stride": self.matrix.pitch, s + "_rows_log2": self.rows_log2,
                s + "_transpose": self.rows_log2 if self.k_last else 0,
                s + "_pattern": self.pattern, s + "_group": self.group, s + "_skip": self.skip,
                s + "_rows": rows, s + "_cols": cols}

    def check_route(self, lane_of, step_outer, ek):
        """Every output lane receives the value the engine grid asks for, at every offset."""
        transpose = self.rows_log2 if self.k_last else 0
        o = np.arange(fm.LANES)
        outer_rel, k_rel = lane_of(o)
        for outer0 in range(0, self.outer_width, step_outer):
            for k0 in range(0, self.k_width, ek):
                offset = k0 * self.outer_width + outer0
                outer_local, k_local = outer0 + outer_rel, k0 + k_rel
                if self.k_last:
                    want = outer_local * self.k_width + k_local
                else:
                    want = k_local * self.outer_width + outer_local
                got = fm.route_map(self.pattern, offset, self.group, transpose,
                                   skip_log2=self.skip)
                if not np.array_equal(got, want):
                    raise ValueError("%s route misses at offset %d" % (self.side, offset))


def walk_levels(count, periods):
    """(stride, trip) levels of a walk of count units, cut where a block ends."""
    cuts = sorted({p for p in periods if 1 < p < count})
    levels, at = [], 1
    for cut in cuts:
        levels.append((at, cut // at))
        at = cut
    levels.append((at, ceil_div(count, at)))
    return levels


def period(operand, axis, step):
    width = operand.width(axis)
    return width // step if step < width else 1


def moves(level, operand, axis, step, stride, trip):
    """Offset or address increments of one operand in a level of the given stride."""
    s = operand.side
    distance = stride * step
    width = operand.width(axis)
    if distance < width:
        assert distance * trip <= width
        level[s + "_off_inc"] = level.get(s + "_off_inc", 0) + distance * operand.scale(axis)
        return 0
    assert distance % width == 0
    blocks = distance // width
    level[s + "_inc"] = (level.get(s + "_inc", 0) + blocks * operand.block_words(axis)) % (
        fm.UMEM_WORDS)
    return blocks


def dimension(count, walkers, fields, hold=False, limit=None):
    """Levels of one walk. walkers are (operand, axis, elements a unit); fields are the
    increments of the other step fields for one unit."""
    periods = [period(op, axis, step) for op, axis, step in walkers]
    if limit:
        periods.append(limit)
    levels = []
    for stride, trip in walk_levels(count, periods):
        level = dict(trip=trip)
        for op, axis, step in walkers:
            blocks = moves(level, op, axis, step, stride, trip)
            if hold and blocks:
                level[op.side + "_hold_inc"] = blocks % ft.HOLD_ENTRIES
        for name, value in fields.items():
            level[name] = (stride * value) % MODULI.get(name, fm.UMEM_WORDS)
        levels.append(level)
    return levels


def hold_by_slot(levels):
    """Hold entries of the slot levels of a K split, as the planning model counts blocks.

    In a level where an operand's block address moves, each slot gets its own hold entry,
    and where the block stays, the slots share the entry of the first. Otherwise the parts
    of K would take turns in one entry, and every block of the operand that the slots
    share would be fetched once per part and output block.
    """
    if ft.HOLD_ENTRIES < ft.SLOTS:
        return
    for level in levels:
        for side in ("a", "b"):
            moved = level.get(side + "_inc", 0)
            level[side + "_hold_inc"] = level.get("slot_inc", 0) if moved else 0


class TiledStep:
    """Commands of one OS step of the planning model, and the plan they follow."""

    tiled = True

    def __init__(self, name, plan, a, a_layout, b, b_layout, c, acc_rows):
        am, bm = matmul_inputs(a, a_layout, b, b_layout)
        self.M, self.K = am.shape
        self.N = bm.shape[1]
        self.name, self.plan = name, plan
        if plan["mode"] != "OS":
            raise ValueError("%s: the host plan runs OS only, the model chose %s"
                             % (name, plan["mode"]))
        self.er, self.ec, self.ek = plan["er"], plan["ec"], plan["ek"]
        order, routes = plan["route"]
        self.order = order
        self.A = TiledOperand("a", a, a_layout == "mk", self.M, self.K, *routes["A"])
        self.B = TiledOperand("b", b, b_layout == "nk", self.N, self.K, *routes["B"])
        self.c = c
        positions = ft.engine_positions(order, dict(er=self.er, ec=self.ec, ek=self.ek))
        self.check_grid(positions)
        self.g = len(positions["ek"])
        self.p = positions["ek"][0] if self.g else 0
        if self.g and self.p != fm.LANES_LOG2 - self.g:
            raise ValueError("%s: k engines at lane bit %d" % (name, self.p))
        self.segments_log2 = self.er.bit_length() - 1
        self.acc_rows = acc_rows
        self.m_blocks = ceil_div(self.M, fm.PE_DIM * self.er)
        self.n_blocks = ceil_div(self.N, fm.PE_DIM * self.ec)
        self.k_steps = ceil_div(self.K, self.ek)
        self.commands = []
        self.summary = []
        self.build()

    def check_grid(self, positions):
        """Routes against the engine grid: A lane i of engine (er, ec, ek) is A[4 er + i, ek]
        and B lane j is B[ek, 4 ec + j]."""
        def field(o, name):
            value = 0
            for bit, position in enumerate(positions[name]):
                value |= ((o >> position) & 1) << bit
            return value

        def lanes(name):
            return lambda o: (fm.PE_DIM * field(o, name) + o % fm.PE_DIM, field(o, "ek"))

        self.A.check_route(lanes("er"), fm.PE_DIM * self.er, self.ek)
        self.B.check_route(lanes("ec"), fm.PE_DIM * self.ec, self.ek)
        # Reduced lanes are (j, ec, er), so a drained row is er segments of 4 Ec values
        kept = [name for name in self.order if name != "ek"]
        if self.er > 1 and self.ec > 1 and kept != ["ec", "er"]:
            raise ValueError("%s: engine fields %s" % (self.name, "/".join(self.order)))

    def contract(self, m0, n0, levels, label):
        A, B, c = self.A, self.B, self.c
        a_addr, a_off = A.start(m0, 0)
        b_addr, b_off = B.start(n0, 0)
        per_word = getattr(c, "per_word", 8)
        out_lanes = min(fm.PE_DIM * self.ec, self.N - n0)
        if self.segments_log2 and out_lanes % per_word:
            raise ValueError("%s: segment of %d lanes" % (self.name, out_lanes))
        fields = dict(a_addr=a_addr, b_addr=b_addr, a_offset=a_off, b_offset=b_off, slot=0,
                      drain=1, drain_addr=c.base + m0 * c.pitch + n0 // per_word,
                      drain_pitch=c.pitch, out_lanes=out_lanes,
                      segments_log2=self.segments_log2, r0=A.matrix.region(),
                      r1=B.matrix.region(), w1=c.region())
        fields.update(A.fields())
        fields.update(B.fields())
        if self.g:
            fields.update(reduce_lanes=self.g, reduce_pos=self.p)
        levels = [level for level in levels if level["trip"] > 1] or [dict(trip=1)]
        self.emit(fields, levels, label)

    def emit(self, fields, levels, label):
        """Commands of one loop nest. A nest deeper than the six levels of a command is cut
        into one command per index of its outermost level, which never sums."""
        if len(levels) > MAX_DEPTH:
            outer = levels[-1]
            if outer.get("pe_reduce") or outer.get("acc_reduce"):
                raise ValueError("%s: %d loop levels" % (self.name, len(levels)))
            for index in range(outer["trip"]):
                part = dict(fields)
                for name, increment, modulus in SPLIT_FIELDS:
                    part[name] = (fields[name] + index * outer.get(increment, 0)) % modulus
                self.emit(part, levels[:-1], label)
            return
        rows = min(fm.ACC_ROWS, self.rows_needed(levels))
        row0 = self.acc_rows.take(rows)
        fields = dict(fields, row=row0, depth=len(levels), w0=acc_rows_region(row0, rows))
        loops = [fm.loop(index, **level) for index, level in enumerate(levels)]
        self.summary.append(dict(slots=label, levels=levels, fields=fields))
        self.commands += loops + [contract_words(fm.MODE_OS, self.c, False, **fields)]

    @staticmethod
    def rows_needed(levels):
        """Rows that the command's steps reach, from the row increments of its levels."""
        return fm.PE_DIM + sum((level["trip"] - 1) * level.get("row_inc", 0) for level in levels)

    def build(self):
        label = self.plan["slots"]
        if label not in ("M", "N", "M+K", "N+K", "K", "MN", "MN+K"):
            raise ValueError("%s: slot tiling %s" % (self.name, label))
        if label.startswith("MN"):
            # Blocks in rows of N, each row tiled on its own with a K split for its rest.
            # That keeps the planned steps, though not the model's order of the blocks.
            for m in range(self.m_blocks):
                self.tile(m * fm.PE_DIM * self.er, self.n_blocks, 1, False)
            return
        along_m = label.startswith("M") or label == "K" and self.n_blocks == 1
        if along_m:
            self.tile(0, self.m_blocks, self.n_blocks, True)
        else:
            self.tile(0, self.n_blocks, self.m_blocks, False)

    def tile(self, m_start, blocks, other, along_m):
        """Slots over blocks along M (or N) from m_start, repeated over other blocks."""
        A, B, c = self.A, self.B, self.c
        rows_a, rows_b = fm.PE_DIM * self.er, fm.PE_DIM * self.ec
        per_word = getattr(c, "per_word", 8)
        full = blocks // ft.SLOTS * ft.SLOTS
        if other != 1 and full != blocks:
            raise ValueError("%s: K split with %d blocks across" % (self.name, other))
        slot_walk = (A, "outer", rows_a) if along_m else (B, "outer", rows_b)
        slot_drain = rows_a * c.pitch if along_m else rows_b // per_word
        k_walk = [(A, "k", self.ek), (B, "k", self.ek)]

        if full:
            # Slots take four output blocks along M or N
            levels = dimension(ft.SLOTS, [slot_walk],
                               dict(slot_inc=1, row_inc=fm.PE_DIM, drain_inc=slot_drain), hold=True)
            for level in dimension(self.k_steps, k_walk, {}):
                level["pe_reduce"] = 1
                levels.append(level)
            tiles = full // ft.SLOTS
            tile_rows = ft.SLOTS * fm.PE_DIM
            if tiles > 1:
                op, axis, step = slot_walk
                levels += dimension(tiles, [(op, axis, ft.SLOTS * step)],
                                    dict(row_inc=tile_rows, drain_inc=ft.SLOTS * slot_drain))
            if other > 1:
                walker = (B, "outer", rows_b) if along_m else (A, "outer", rows_a)
                drain = rows_b // per_word if along_m else rows_a * c.pitch
                levels += dimension(other, [walker], dict(row_inc=tile_rows * tiles,
                                                          drain_inc=drain))
            self.contract(m_start, 0, levels, "M" if along_m else "N")

        rest = blocks - full
        if rest:
            # The blocks left over split K between the slots of a command of their own
            parts = ft.SLOTS // math.gcd(rest, ft.SLOTS)
            if self.k_steps < parts or self.k_steps % parts:
                raise ValueError("%s: %d k-steps in %d parts" % (self.name, self.k_steps, parts))
            per_tile = ft.SLOTS // parts
            levels, stride = [], 1
            k_levels = dimension(self.k_steps, k_walk, {}, limit=parts)
            for level in k_levels:
                if stride >= parts:
                    break
                level.update(acc_reduce=1, slot_inc=stride % ft.SLOTS)
                levels.append(level)
                stride *= level["trip"]
            inner = len(levels)
            levels += dimension(min(rest, per_tile), [slot_walk],
                                dict(slot_inc=parts, row_inc=fm.PE_DIM, drain_inc=slot_drain),
                                hold=True)
            hold_by_slot(levels)
            for level in k_levels[inner:]:
                level["pe_reduce"] = 1
                levels.append(level)
            tiles = ceil_div(rest, per_tile)
            if tiles > 1:
                op, axis, step = slot_walk
                levels += dimension(tiles, [(op, axis, per_tile * step)],
                                    dict(row_inc=fm.PE_DIM * per_tile,
                                         drain_inc=per_tile * slot_drain))
            m0, n0 = (m_start + full * rows_a, 0) if along_m else (m_start, full * rows_b)
            self.contract(m0, n0, levels, "K/%d" % parts)


class UntiledStep:
    """A step of the layer on the plan of 4 x 4 engine blocks, and why it is not tiled."""

    tiled = False

    def __init__(self, plan, reason, commands):
        self.name, self.plan, self.reason = plan["name"], plan, reason
        self.commands = commands
        self.summary = []


# Reference TT layer


TT_MODES = (8, 12, 8)
TT_TOKENS = 64


def tt_layer(session, lay, ranks, passes=False):
    """Forward and backward of the reference TT layer, every step as the planning model
    tiles it.

    ranks is (r0, r1, r2, r3). Intermediates are stored densely, so r1 and r2 must be
    multiples of 8 and 8 * r3 a multiple of 8. Returns the load commands, the work, the
    stores and a check of the final results. With passes, the work is a list of the
    forward and the backward commands. The layer's own MACs of the two passes go to
    session.layer_macs.
    """
    r0, r1, r2, r3 = ranks
    d1, d2, d3 = TT_MODES
    t = TT_TOKENS
    assert r1 % 8 == 0 and r2 % 8 == 0
    rng = session.rng
    x = random_bf16(rng, (t, r0))
    g1 = random_bf16(rng, (r0, d1 * r1), 1 / np.sqrt(r0))
    g2 = random_bf16(rng, (r1, d2 * r2), 1 / np.sqrt(r1))
    g3 = random_bf16(rng, (r2, d3 * r3), 1 / np.sqrt(r2))
    dy = random_bf16(rng, (t * d1 * d2, d3 * r3))
    loads = []

    def load(values):
        m, cmds = lay.matrix(values, alloc_rows=values.shape[0])
        loads.extend(cmds)
        return m

    def out(rows, cols):
        m, cmds = lay.output(rows, cols, False, pitch=ceil_div(cols, 8))
        loads.extend(cmds)
        return m

    def reshaped(m, rows, cols):
        """The same dense words seen with another row length."""
        assert m.pitch * 8 == m.cols and (m.rows * m.cols) == rows * cols
        other = Matrix(np.zeros((rows, cols), np.uint16), 0, cols // 8, rows)
        other.base = m.base
        other.per_word = 8
        other.region = m.region
        return other

    xm, g1m, g2m, g3m, dym = load(x), load(g1), load(g2), load(g3), load(dy)
    t1 = out(t, d1 * r1)
    w = out(r1 * d2, d3 * r3)
    y = out(t * d1 * d2, d3 * r3)
    z = out(r1, d2 * d3 * r3)
    dg3 = out(r2, d3 * r3)
    dg2 = out(r1, d2 * r2)
    dt1 = out(t * d1, r1)
    dx = out(t, r0)
    dg1 = out(r0, d1 * r1)
    t1_tall = reshaped(t1, t * d1, r1)
    g2_tall = reshaped(g2m, r1 * d2, r2)
    w_wide = reshaped(w, r1, d2 * d3 * r3)
    dy_wide = reshaped(dym, t * d1, d2 * d3 * r3)
    z_tall = reshaped(z, r1 * d2, d3 * r3)

    # G2 and G3 are contracted first into W (r1 x 12 x 8 r3), so T2 and dT2 are never
    # formed. Through T2, the 6144-row steps had only the 8 r3 lanes of G3 to fill.
    work = []
    acc_rows = AccRows()
    layer_macs = []

    planned, _ = ft.plan_layer(tuple(ranks))
    session.tt_steps = []

    def step(a_mat, a_layout, b_mat, b_layout, c_mat):
        am, bm = matmul_inputs(a_mat, a_layout, b_mat, b_layout)
        plan = planned[len(layer_macs)]
        shape = (am.shape[0], am.shape[1], bm.shape[1], a_layout == "mk", b_layout == "nk")
        assert shape == ft.shape_of(plan), (plan["name"], shape)
        layer_macs.append(am.shape[0] * am.shape[1] * bm.shape[1])
        try:
            tiled = TiledStep(plan["name"], plan, a_mat, a_layout, b_mat, b_layout, c_mat,
                              acc_rows)
        except ValueError as error:
            # A block that the matrix fills only in part needs tails, which the tiled plan
            # does not give, so such a step keeps the plan of 4 x 4 engine blocks
            tiled = UntiledStep(plan, str(error), plan_os_chunked(a_mat, a_layout, b_mat,
                                                                  b_layout, c_mat, acc_rows))
        tiled.macs = layer_macs[-1]
        session.tt_steps.append(tiled)
        return tiled.commands

    # Forward
    work += step(g2_tall, "mk", g3m, "kn", w)
    work += step(xm, "mk", g1m, "kn", t1)
    work += step(t1_tall, "mk", w_wide, "kn", reshaped(y, t * d1, d2 * d3 * r3))
    forward_length = len(work)
    forward_steps = len(layer_macs)
    # Backward through Z = T1'^T dY', which gives dG2 and dG3. A step that reads a result
    # is placed one step after the step that writes it.
    dt1_wide = reshaped(dt1, t, d1 * r1)
    work += step(dy_wide, "mk", w_wide, "nk", dt1)
    work += step(t1_tall, "km", dy_wide, "kn", z)
    work += step(dt1_wide, "mk", g1m, "nk", dx)
    work += step(g2_tall, "km", z_tall, "kn", dg3)
    work += step(xm, "km", dt1_wide, "kn", dg1)
    work += step(z_tall, "mk", g3m, "nk", reshaped(dg2, r1 * d2, r2))
    # The layer's own multiply-accumulates, M x K x N summed over the steps of each pass
    session.layer_macs = (sum(layer_macs[:forward_steps]), sum(layer_macs[forward_steps:]))
    if passes:
        work = [work[:forward_length], work[forward_length:]]
    results = {"Y": y, "dX": dx, "dG1": dg1, "dG2": dg2, "dG3": dg3}
    stores = [lay.store(m) for m in results.values()]

    # Float64 chain on the same BF16 inputs, without the BF16 roundings in between
    f = lambda v: bn(v)
    X, G1, G2, G3, DY = f(x), f(g1), f(g2), f(g3), f(dy)
    T1 = X @ G1
    T2 = T1.reshape(t * d1, r1) @ G2
    Y = T2.reshape(-1, r2) @ G3
    DG3 = T2.reshape(-1, r2).T @ DY
    DT2 = DY @ G3.T
    DG2 = T1.reshape(t * d1, r1).T @ DT2.reshape(t * d1, d2 * r2)
    DT1 = DT2.reshape(t * d1, d2 * r2) @ G2.T
    DX = DT1.reshape(t, d1 * r1) @ G1.T
    DG1 = X.T @ DT1.reshape(t, d1 * r1)
    exact = {"Y": Y, "dX": DX, "dG1": DG1, "dG2": DG2, "dG3": DG3}

    def check(model):
        if model.reg["ERR_CODE"]:
            raise fm.CaseError("command %d stopped the layer with error %d" % (
                model.reg["ERR_INDEX"], model.reg["ERR_CODE"]))
        errors = {}
        for name, m in results.items():
            data, unknown = model.umem.words(np.arange(m.base, m.base + m.rows * m.pitch))
            if unknown.any():
                raise fm.CaseError("%s not fully written" % name)
            got = bn(data.reshape(-1).view(np.uint16)).reshape(m.rows, m.cols)
            want = exact[name]
            errors[name] = np.linalg.norm(got - want) / np.linalg.norm(want)
            # BF16 intermediates, up to three deep, bound the chain loosely
            if not errors[name] <= 2.0 ** -6:
                raise fm.CaseError("%s off the float64 chain by %.3g" % (name, errors[name]))
        return errors

    return loads, work, stores, check


def bn(bits):
    return fn.bf16_bits_to_f32(bits).astype(np.float64)


# Operands at any row pitch, and the planned contractions with the busiest fetch ports


class StridedMatrix(Matrix):
    """A BF16 matrix whose rows lie `pitch` words apart, at any pitch.

    Below the row length the rows overlap, as in a sliding-window view of one run of
    elements, so the values come from that run: element (r, c) is element
    8 * pitch * r + c of `flat`.
    """

    def __init__(self, flat, rows, cols, pitch):
        flat = np.asarray(flat, dtype=np.uint16)
        assert len(flat) >= self.span(rows, cols, pitch)
        index = 8 * pitch * np.arange(rows)[:, None] + np.arange(cols)[None, :]
        self.values = flat[index]
        self.flat = flat
        self.rows, self.cols = rows, cols
        self.base = 0
        self.pitch = pitch
        self.alloc_rows = rows

    @staticmethod
    def span(rows, cols, pitch):
        """Elements from the first of row 0 to the last of the last row."""
        return 8 * pitch * (rows - 1) + cols

    @property
    def overlapping(self):
        return self.pitch < ceil_div(self.cols, 8)

    @staticmethod
    def size(rows, cols, pitch):
        """Words of the operand's region, 16 words of block reach included."""
        return max(rows * pitch, (rows - 1) * pitch + ceil_div(cols, 8)) + 16

    @property
    def words(self):
        return self.size(self.rows, self.cols, self.pitch)


def fetch_rate(plan):
    """Blocks that both fetch ports take per compute step under a plan of the model."""
    return sum(plan["blocks"]) / plan["steps"]


def busiest_layer_step(ranks=(32, 32, 32, 1)):
    """The step of the reference layer whose plan fetches the most blocks per compute step."""
    steps, _ = ft.plan_layer(ranks)
    return max(steps, key=fetch_rate)


DENSE_SIZES = (4, 8, 16, 32, 64, 128, 256)


def busiest_dense_shape(k_last, sizes=DENSE_SIZES):
    """(M, K, N) of the dense OS contraction whose plan fetches the most blocks per step.

    Both operands are K-last or neither is. Among shapes of the same rate the one with the
    most compute steps wins, then the smallest M, K and N in that order.
    """
    best = None
    for M in sizes:
        for K in sizes:
            for N in sizes:
                plan = ft.plan_mode((M, K, N, k_last, k_last), "OS", ft.WB_ENTRIES)
                if plan is None:
                    continue
                key = (-fetch_rate(plan), -plan["steps"], M, K, N)
                if best is None or key < best:
                    best = key
    return best[2:]
