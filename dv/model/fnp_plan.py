"""Command lists for contractions in the three dataflow modes, and their checks."""

import numpy as np

import fnp_model as fm
import fnp_numerics as fn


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


# Reference TT layer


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


class AccRows:
    """Hands out accumulation rows in turn, so that parts in a row seldom share rows."""

    def __init__(self):
        self.next = 0

    def take(self, rows):
        if self.next + rows > fm.ACC_ROWS:
            self.next = 0
        row = self.next
        self.next += rows
        return row


def plan_os_chunked(a, a_layout, b, b_layout, c, acc_rows=None):
    """OS contractions over parts small enough for one command each."""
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


TT_MODES = (8, 12, 8)
TT_TOKENS = 64


def tt_layer(session, lay, ranks, passes=False):
    """Forward and backward of the reference TT layer as OS contractions.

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

    def step(a_mat, a_layout, b_mat, b_layout, c_mat):
        am, bm = matmul_inputs(a_mat, a_layout, b_mat, b_layout)
        layer_macs.append(am.shape[0] * am.shape[1] * bm.shape[1])
        return plan_os_chunked(a_mat, a_layout, b_mat, b_layout, c_mat, acc_rows=acc_rows)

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
