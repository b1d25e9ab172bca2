"""Directed top-level cases of the engine tiling: band and grid routes, lane reductions,
output-stationary engine grids, PAIR, drain segments and the new illegal commands."""

import numpy as np

import fnp_model as fm
import fnp_numerics as fn
import fnp_plan as fp
from cases import case, copy_job, finish, start, wait_stop
from fnp_case import Session

OS, WS, IS = fm.MODE_OS, fm.MODE_WS, fm.MODE_IS
BLOCK_WORDS = 16


def log2(value):
    assert value > 0 and value & (value - 1) == 0
    return value.bit_length() - 1


class Bench:
    """Operand and output areas, accumulation rows and the command list of one case."""

    def __init__(self, name, seed):
        self.s = Session(name, seed)
        self.lay = fp.Layout(self.s, 0x0100_0000)
        self.loads, self.work, self.stores = [], [], []
        self.next_row = 0
        self.checks = []

    def area(self, words, values=None):
        """Random BF16 words in the unified memory, as a matrix of one-word rows."""
        if values is None:
            values = fp.random_bf16(self.s.rng, (words, 8))
        m, load = self.lay.matrix(values, alloc_rows=values.shape[0])
        self.loads += load
        return m

    def output(self, words):
        m, load = self.lay.output(words, 8, False, pitch=1)
        self.loads += load
        self.stores.append(self.lay.store(m))
        return m

    def rows(self, count):
        if self.next_row + count > fm.ACC_ROWS:
            self.next_row = 0
        row0 = self.next_row
        self.next_row += count
        return row0

    def contract(self, levels, reads, out=None, acc=None, **fields):
        """LOOP commands and one CONTRACT, with its regions."""
        words = {}
        if out is not None:
            words["w1"] = out.region()
            fields.setdefault("drain_addr", out.base)
            fields.setdefault("drain", 1)
        if acc is not None:
            row0, count = acc
            words["w0"] = fm.acc_region(row0, count)
            fields.setdefault("row", row0)
        for name, m in zip(("r0", "r1"), reads):
            words[name] = m.region()
        commands = [fm.loop(level, **kw) for level, kw in enumerate(levels)]
        commands.append(fm.contract(depth=len(levels), **fields, **words))
        self.work += commands
        return commands[-1]

    def run(self):
        start(self.s)
        self.s.mark(self.s.name)
        self.s.run(self.loads + self.work + self.stores)
        for check in self.checks:
            check(self.s.model)
        return finish(self.s)


# Route jobs: one operand routed, the other identity, so every engine's products show
# which lanes it received. Two k-steps a tile and three tiles whose offsets move.


def route_job(bench, mode, side, pattern, group, skip, offset, transpose=0, rows_log2=0,
              valid=None, offset_inc=(0, 0), fp32=False):
    other = "b" if side == "a" else "a"
    rows = 1 << rows_log2
    if valid is None:
        valid = (rows, fm.LANES >> rows_log2)
    a = bench.area(3 * BLOCK_WORDS)
    b = bench.area(3 * BLOCK_WORDS)
    routed = {side + "_pattern": pattern, side + "_group": group, side + "_skip": skip,
              side + "_offset": offset, side + "_transpose": transpose,
              side + "_rows_log2": rows_log2, side + "_stride": BLOCK_WORDS >> rows_log2,
              side + "_rows": valid[0], side + "_cols": valid[1],
              other + "_rows": 1, other + "_cols": fm.LANES}
    per_word = 4 if fp32 else 8
    pitch = fm.LANES // per_word + 1
    fields = dict(mode=mode, a_addr=a.base, b_addr=b.base, out_lanes=fm.LANES,
                  drain_pitch=pitch, drain_fmt=fm.FMT_FP32 if fp32 else fm.FMT_BF16, **routed)
    if mode == OS:
        out = bench.output(3 * 4 * pitch)
        levels = [dict(trip=2, pe_reduce=1, a_inc=BLOCK_WORDS, b_inc=BLOCK_WORDS),
                  dict(trip=3, slot_inc=1, row_inc=4, drain_inc=4 * pitch,
                       a_off_inc=offset_inc[0], b_off_inc=offset_inc[1])]
        bench.contract(levels, (a, b), out, (bench.rows(12), 12), **fields)
        return
    # WS and IS: slot 0 of the held operand is preloaded one PE row a step, half a block apart
    held = "b" if mode == WS else "a"
    pre = dict(fields, preload=1, drain=0)
    bench.contract([dict(trip=4, pe_inc=1, **{held + "_inc": BLOCK_WORDS // 2})], (a, b),
                   None, None, **pre)
    out = bench.output(3 * pitch)
    stream = "a" if mode == WS else "b"
    levels = [dict(trip=3, row_inc=1, drain_inc=pitch, a_off_inc=offset_inc[0],
                   b_off_inc=offset_inc[1], **{stream + "_inc": BLOCK_WORDS})]
    bench.contract(levels, (a, b), out, (bench.rows(3), 3), **fields)


def route_configs(pattern):
    """(L, S) pairs, with every L + S = 7 and smaller ones, each with its transposes."""
    pairs = [(0, 7), (2, 5), (3, 4), (4, 3), (5, 2), (6, 1), (7, 0), (2, 1), (2, 2), (2, 3),
             (1, 2), (3, 1), (4, 2), (0, 3), (1, 1)]
    jobs = []
    for n, (group, skip) in enumerate(pairs):
        side = "ab"[n % 2]
        rows_log2 = (0, 2, 4, 3, 1)[n % 5]
        transpose = rows_log2 if n % 3 else (7 if n % 2 else 0)
        offset = (0x5A + 37 * n) % fm.LANES
        valid = None
        if n % 4 == 1:
            valid = (max(1, (1 << rows_log2) - 1), max(1, (fm.LANES >> rows_log2) - 3))
        inc = (53, 0) if side == "a" else (0, 91)
        jobs.append(dict(side=side, pattern=pattern, group=group, skip=skip, offset=offset,
                         transpose=transpose, rows_log2=rows_log2, valid=valid,
                         offset_inc=inc, fp32=n % 3 == 2))
    return jobs


def route_case(name, seed, pattern):
    bench = Bench(name, seed)
    for n, job in enumerate(route_configs(pattern)):
        route_job(bench, OS, **job)
    # The same routes on the streamed operand of WS and the held one of IS
    route_job(bench, WS, "a", pattern, 2, 3, 0x35, transpose=4, rows_log2=4, offset_inc=(23, 0))
    route_job(bench, WS, "a", pattern, 0, 7, 0x6C, offset_inc=(45, 0), fp32=True)
    route_job(bench, IS, "b", pattern, 3, 4, 0x11, transpose=2, rows_log2=2, offset_inc=(0, 77))
    route_job(bench, IS, "a", pattern, 4, 2, 0x2B, transpose=3, rows_log2=3)
    route_job(bench, WS, "b", pattern, 1, 5, 0x47, transpose=1, rows_log2=1)
    return bench.run()


@case
def tiling_band(seed):
    """Band routes with L + S up to 7 on A and B, with and without transpose, OS, WS and IS."""
    return route_case("tiling_band", seed, fm.BAND)


@case
def tiling_grid(seed):
    """Grid routes with L + S up to 7 on A and B, with and without transpose, OS, WS and IS."""
    return route_case("tiling_grid", seed, fm.GRID)


# Lane reductions at every (g, p) on identity operands, in OS, WS and IS


def reduce_job(bench, mode, g, p, fp32=False, lane_offset=0, valid_b=fm.LANES, old_field=False):
    a = bench.area(3 * BLOCK_WORDS)
    b = bench.area(3 * BLOCK_WORDS)
    width = fm.LANES >> g
    out_lanes = max(1, width - (3 if width > 8 else 0))
    if 8 * lane_offset + out_lanes > fm.LANES:
        lane_offset = 0
    per_word = 4 if fp32 else 8
    pitch = fp.ceil_div(out_lanes, per_word) + 2
    reduction = dict(reduce=g) if old_field else dict(reduce_lanes=g, reduce_pos=p)
    fields = dict(mode=mode, a_addr=a.base, b_addr=b.base, a_rows=1, a_cols=fm.LANES,
                  b_rows=1, b_cols=valid_b, out_lanes=out_lanes, lane_offset=lane_offset,
                  drain_pitch=pitch, drain_fmt=fm.FMT_FP32 if fp32 else fm.FMT_BF16,
                  **reduction)
    if mode == OS:
        out = bench.output(2 * 4 * pitch)
        levels = [dict(trip=3, pe_reduce=1, a_inc=BLOCK_WORDS, b_inc=BLOCK_WORDS,
                       b_off_inc=0),
                  dict(trip=2, slot_inc=1, row_inc=4, drain_inc=4 * pitch, a_off_inc=0)]
        bench.contract(levels, (a, b), out, (bench.rows(8), 8), **fields)
        return
    held = "b" if mode == WS else "a"
    pre = dict(fields, preload=1, drain=0)
    bench.contract([dict(trip=4, pe_inc=1, **{held + "_inc": BLOCK_WORDS // 2})], (a, b),
                   None, None, **pre)
    out = bench.output(3 * pitch)
    stream = "a" if mode == WS else "b"
    bench.contract([dict(trip=3, row_inc=1, drain_inc=pitch, **{stream + "_inc": BLOCK_WORDS})],
                   (a, b), out, (bench.rows(3), 3), **fields)


@case
def tiling_reduce(seed):
    """Lane reductions g = 1 to 7 at p = 0, 2 and 7 - g, in OS, WS and IS, BF16 and FP32."""
    bench = Bench("tiling_reduce", seed)
    n = 0
    for g in range(1, 8):
        for p in sorted({0, 2, 7 - g}):
            if p + g > 7:
                continue
            mode = (OS, WS, IS)[n % 3]
            reduce_job(bench, mode, g, p, fp32=n % 2 == 1, lane_offset=n % 3,
                       valid_b=fm.LANES - (n % 5))
            n += 1
    # The w3 engine group, which is p = 2
    reduce_job(bench, OS, 3, 2, old_field=True)
    reduce_job(bench, WS, 5, 2, old_field=True, fp32=True)
    return bench.run()


# Output-stationary engine grids of the plan: Er x Ec x Ek engines, fields ec, er, ek
# from the low engine bit, ek reduced at p = 7 - g, and one drain segment per er.


def grid_matmul(bench, er, ec, ek, M, K, N, a_layout, b_layout, fp32=False, k_split=0):
    """C = A B on an Er x Ec x Ek grid, one N tile, with a float64 check of the drain."""
    rng = bench.s.rng
    a_vals = fp.random_bf16(rng, (M, K))
    b_vals = fp.random_bf16(rng, (K, N))
    a_chunks, b_chunks = ec, er
    a_k = ec * ek
    b_k = er * ek
    # A: held lane m + 4 Er kk, grid L = 2, S = log2 Ec
    if a_layout == "mk":
        a_rows_log2, a_t = log2(4 * er), log2(4 * er)
        a_pitch = fp.ceil_div(K, 8) + 1
        a_store = np.zeros((fp.ceil_div(M, 4 * er) * 4 * er + 16, a_pitch * 8), np.uint16)
        a_store[:M, :K] = a_vals
        a_mblock, a_kblock = 4 * er * a_pitch, a_k // 8
        a_valid = (4 * er, a_k)
    else:
        a_rows_log2, a_t = log2(a_k), 0
        a_pitch = fp.ceil_div(M, 8) + 1
        a_store = np.zeros((fp.ceil_div(K, a_k) * a_k + 16, a_pitch * 8), np.uint16)
        a_store[:K, :M] = a_vals.T
        a_mblock, a_kblock = 4 * er // 8, a_k * a_pitch
        a_valid = (a_k, 4 * er)
    # B: held lane n + 4 Ec kk, grid L = log2 (4 Ec), S = log2 Er
    if b_layout == "kn":
        b_rows_log2, b_t = log2(b_k), 0
        b_pitch = fp.ceil_div(N, 8) + 1
        b_store = np.zeros((fp.ceil_div(K, b_k) * b_k + 16, b_pitch * 8), np.uint16)
        b_store[:K, :N] = b_vals
        b_kblock = b_k * b_pitch
        b_valid = (b_k, N)
    else:
        b_rows_log2, b_t = log2(4 * ec), log2(4 * ec)
        b_pitch = fp.ceil_div(K, 8) + 1
        b_store = np.zeros((4 * ec + 16, b_pitch * 8), np.uint16)
        b_store[:N, :K] = b_vals.T
        b_kblock = b_k // 8
        b_valid = (N, b_k)
    a_words = a_store.reshape(-1, 8)
    b_words = b_store.reshape(-1, 8)
    a = bench.area(len(a_words), a_words)
    b = bench.area(len(b_words), b_words)

    m_blocks = fp.ceil_div(M, 4 * er)
    k_steps = fp.ceil_div(K, ek)
    chunks_lo, chunks_hi = min(a_chunks, b_chunks), max(a_chunks, b_chunks)
    per_word = 4 if fp32 else 8
    width = 4 * ec
    segments_log2 = log2(er)
    pitch = fp.ceil_div(width, per_word) + 1
    g = log2(ek)
    fields = dict(mode=OS, a_addr=a.base, b_addr=b.base, a_stride=a_pitch, b_stride=b_pitch,
                  a_rows_log2=a_rows_log2, a_transpose=a_t, a_pattern=fm.GRID, a_group=2,
                  a_skip=log2(ec), b_rows_log2=b_rows_log2, b_transpose=b_t,
                  b_pattern=fm.GRID, b_group=log2(4 * ec), b_skip=log2(er),
                  a_rows=a_valid[0], a_cols=a_valid[1], b_rows=b_valid[0], b_cols=b_valid[1],
                  out_lanes=width, segments_log2=segments_log2, drain_pitch=pitch,
                  drain_fmt=fm.FMT_FP32 if fp32 else fm.FMT_BF16)
    if g:
        fields.update(reduce_lanes=g, reduce_pos=7 - g)

    # k: chunks within the blocks, then whole blocks. The side with fewer chunks a block
    # moves to its next block first.
    a_off, b_off = fm.LANES // a_chunks, fm.LANES // b_chunks
    k_levels = []
    step = k_split or 1
    if k_split:
        # Part q of the split takes k-steps q, q + P and so on, one slot each
        assert chunks_lo % k_split == 0 and k_steps >= k_split and m_blocks == 1
    k_levels.append(dict(trip=chunks_lo // step, a_off_inc=a_off * step, b_off_inc=b_off * step))
    if chunks_hi > chunks_lo:
        mid = dict(trip=chunks_hi // chunks_lo)
        if a_chunks < b_chunks:
            mid.update(a_inc=a_kblock, b_off_inc=b_off * chunks_lo)
        else:
            mid.update(b_inc=b_kblock, a_off_inc=a_off * chunks_lo)
        k_levels.append(mid)
    outer_trip = fp.ceil_div(k_steps, chunks_hi)
    k_levels.append(dict(trip=outer_trip, a_inc=a_kblock * (chunks_hi // a_chunks),
                         b_inc=b_kblock * (chunks_hi // b_chunks)))
    k_levels = [level for level in k_levels if level["trip"] > 1] or [dict(trip=1)]
    for level in k_levels:
        level["pe_reduce"] = 1
    # Valid k on the side that moves one block an outer step, valid m of the last m-block
    if a_chunks >= b_chunks:
        k_tail, tail = K % a_k, "a_cols_tail" if a_layout == "mk" else "a_rows_tail"
    else:
        k_tail, tail = K % b_k, "b_rows_tail" if b_layout == "kn" else "b_cols_tail"
    if k_tail:
        k_levels[-1][tail] = k_tail
    m_tail = M % (4 * er)
    m_level = dict(trip=m_blocks, slot_inc=1, row_inc=4, drain_inc=4 * er * pitch,
                   a_inc=a_mblock)
    if m_tail:
        m_level["a_rows_tail" if a_layout == "mk" else "a_cols_tail"] = m_tail
    if k_split:
        part = dict(trip=k_split, acc_reduce=1, slot_inc=1, a_off_inc=a_off, b_off_inc=b_off)
        levels = [part] + k_levels
    else:
        assert m_blocks <= 4
        levels = [m_level] + k_levels
    out = bench.output(m_blocks * 4 * er * pitch + 16)
    rows = 4 * m_blocks
    bench.contract(levels, (a, b), out, (bench.rows(rows), rows), **fields)

    def check(model):
        exact = (fn.bf16_bits_to_f32(a_vals).astype(np.float64)
                 @ fn.bf16_bits_to_f32(b_vals).astype(np.float64))
        words = np.arange(M)[:, None] * pitch + np.arange(fp.ceil_div(N, per_word))
        data, unknown = model.umem.words(out.base + words.reshape(-1))
        if unknown.any():
            raise fm.CaseError("%s: drained output missing" % bench.s.name)
        if fp32:
            got = data.reshape(M, -1).view(np.float32)[:, :N].astype(np.float64)
        else:
            got = fn.bf16_bits_to_f32(data.reshape(M, -1).view(np.uint16)[:, :N])
        scale = np.abs(fn.bf16_bits_to_f32(a_vals)) @ np.abs(fn.bf16_bits_to_f32(b_vals))
        bound = (2.0 ** -8 if not fp32 else 0) * np.abs(exact) + K * 2.0 ** -23 * scale
        if not (np.abs(got - exact) <= bound + 1e-30).all():
            raise fm.CaseError("%s: grid %dx%dx%d differs from float64"
                               % (bench.s.name, er, ec, ek))

    bench.checks.append(check)


@case
def tiling_os_grid(seed):
    """OS grids of the plan (ek at the top engine bits, p = 7 - g, segments of er) and K
    split over slots, at sizes off multiples of 4, checked against float64 as well."""
    bench = Bench("tiling_os_grid", seed)
    grid_matmul(bench, 4, 2, 4, 16, 16, 8, "mk", "nk")             # F1 at ranks 8
    grid_matmul(bench, 2, 16, 1, 13, 24, 62, "mk", "kn", fp32=True)  # F2
    grid_matmul(bench, 4, 8, 1, 50, 19, 32, "mk", "kn")             # F3
    grid_matmul(bench, 4, 4, 2, 64, 48, 14, "mk", "nk", fp32=True)  # B1
    grid_matmul(bench, 2, 2, 8, 30, 77, 8, "km", "kn")              # B4
    grid_matmul(bench, 8, 4, 1, 32, 13, 16, "km", "kn")             # B2
    grid_matmul(bench, 4, 2, 4, 12, 40, 6, "mk", "nk", k_split=2)   # M + K, 2 parts
    grid_matmul(bench, 4, 4, 2, 16, 64, 16, "mk", "nk", k_split=4)  # 4 parts
    grid_matmul(bench, 2, 2, 8, 8, 33, 5, "km", "kn", k_split=2)
    grid_matmul(bench, 4, 2, 4, 14, 8, 7, "mk", "nk", k_split=2)    # one k-step a part
    grid_matmul(bench, 4, 4, 2, 16, 8, 13, "mk", "nk", k_split=4)
    # One block of M = 12, N = 8 on 4 x 8 x 1, K = 5, 6 and 9 over four slots
    for k in (5, 6, 9):
        grid_matmul(bench, 4, 8, 1, 12, k, 8, "mk", "kn", fp32=k == 6, k_split=4)
    # Ranks of 1 to 3
    grid_matmul(bench, 2, 2, 8, 2, 9, 1, "km", "kn")
    grid_matmul(bench, 4, 8, 1, 3, 2, 5, "mk", "kn", fp32=True)
    grid_matmul(bench, 4, 4, 2, 1, 3, 2, "mk", "nk")
    return bench.run()


# Drain segments of 2, 4 and 8 in OS, WS and IS, BF16 and FP32, with a pitch


def segment_job(bench, mode, g, p, segments_log2, fp32, pitch_extra, lane_offset, narrow,
                out_tail=0, again=False):
    a = bench.area(3 * BLOCK_WORDS)
    b = bench.area(3 * BLOCK_WORDS)
    per_word = 4 if fp32 else 8
    width = fm.LANES >> (g + segments_log2)
    assert width % per_word == 0
    out_lanes = width - per_word if narrow and width > per_word else width
    if 8 * lane_offset + (width << segments_log2) - width + out_lanes > fm.LANES:
        lane_offset = 0
    pitch = out_lanes // per_word + pitch_extra
    segments = 1 << segments_log2
    reduction = dict(reduce_lanes=g, reduce_pos=p) if g else {}
    fields = dict(mode=mode, a_addr=a.base, b_addr=b.base, a_rows=1, a_cols=fm.LANES - 1,
                  b_rows=1, b_cols=fm.LANES, out_lanes=out_lanes, lane_offset=lane_offset,
                  segments_log2=segments_log2, drain_pitch=pitch,
                  drain_fmt=fm.FMT_FP32 if fp32 else fm.FMT_BF16, **reduction)
    if mode == OS:
        span = 4 * segments * pitch
        out = bench.output(3 * span)
        levels = [dict(trip=2, pe_reduce=1, a_inc=BLOCK_WORDS, b_inc=BLOCK_WORDS),
                  dict(trip=3, slot_inc=1, row_inc=4, drain_inc=span, out_tail=out_tail)]
        row0 = bench.rows(12)
        bench.contract(levels, (a, b), out, (row0, 12), **fields)
        if again:
            # The same updates added to the rows, segment lanes only
            bench.contract(levels, (a, b), bench.output(3 * span), (row0, 12), accumulate=1,
                           **fields)
        return
    held = "b" if mode == WS else "a"
    pre = dict(fields, preload=1, drain=0)
    bench.contract([dict(trip=4, pe_inc=1, **{held + "_inc": BLOCK_WORDS // 2})], (a, b),
                   None, None, **pre)
    span = segments * pitch
    out = bench.output(3 * span)
    stream = "a" if mode == WS else "b"
    levels = [dict(trip=3, row_inc=1, drain_inc=span, out_tail=out_tail,
                   **{stream + "_inc": BLOCK_WORDS})]
    row0 = bench.rows(3)
    bench.contract(levels, (a, b), out, (row0, 3), **fields)
    if again:
        bench.contract(levels, (a, b), bench.output(3 * span), (row0, 3), accumulate=1,
                       **fields)


@case
def tiling_segments(seed):
    """Drain segments G = 1 to 3, BF16 and FP32, pitches above the segment, lane offsets,
    output-lanes tails and ACCUMULATE onto segmented rows."""
    bench = Bench("tiling_segments", seed)
    n = 0
    for segments_log2 in (1, 2, 3):
        for fp32 in (False, True):
            for mode in (OS, WS, IS):
                g, p = ((0, 0), (1, 6), (2, 0), (1, 0))[n % 4]
                per_word = 4 if fp32 else 8
                if (fm.LANES >> (g + segments_log2)) % per_word:
                    g, p = 0, 0
                segment_job(bench, mode, g, p, segments_log2, fp32, pitch_extra=n % 3,
                            lane_offset=n % 2, narrow=n % 5 == 2)
                n += 1
    # A last tile whose output-lanes tail cuts each segment inside a word
    segment_job(bench, OS, 1, 6, 2, False, 1, 0, False, out_tail=5)
    segment_job(bench, WS, 0, 0, 1, True, 0, 1, False, out_tail=6)
    segment_job(bench, IS, 2, 0, 1, False, 2, 0, False, out_tail=8)
    # Last lane written at 127 exactly, segments one word apart
    segment_job(bench, WS, 0, 0, 1, False, 0, 1, True)
    # ACCUMULATE onto rows that hold segments
    segment_job(bench, OS, 0, 0, 2, True, 1, 1, False, again=True)
    segment_job(bench, WS, 1, 6, 3, False, 0, 0, False, again=True)
    segment_job(bench, IS, 0, 0, 1, False, 1, 2, True, again=True)
    return bench.run()


# PAIR: two slots with two halves of K for the same outputs, summed in the extra stage


def pair_job(bench, mode, g, p, fp32=False, accumulate=False, segments_log2=0, rows=3):
    a = bench.area(5 * BLOCK_WORDS)
    b = bench.area(5 * BLOCK_WORDS)
    per_word = 4 if fp32 else 8
    width = fm.LANES >> (g + segments_log2)
    out_lanes = width if segments_log2 else max(1, width - 1)
    pitch = fp.ceil_div(out_lanes, per_word) + 1
    held = "b" if mode == WS else "a"
    stream = "a" if mode == WS else "b"
    fields = dict(mode=mode, a_addr=a.base, b_addr=b.base, a_rows=1, a_cols=fm.LANES,
                  b_rows=1, b_cols=fm.LANES - 2, out_lanes=out_lanes,
                  reduce_lanes=g, reduce_pos=p, segments_log2=segments_log2,
                  drain_pitch=pitch, drain_fmt=fm.FMT_FP32 if fp32 else fm.FMT_BF16)
    pre = dict(fields, preload=1)
    bench.contract([dict(trip=4, pe_inc=1, **{held + "_inc": BLOCK_WORDS // 2}),
                    dict(trip=2, slot_inc=1, **{held + "_inc": 2 * BLOCK_WORDS})], (a, b),
                   None, None, **pre)
    row0 = bench.rows(rows)
    if accumulate:
        # Rows that the paired command adds to
        first = bench.output(rows * pitch << segments_log2)
        bench.contract([dict(trip=rows, row_inc=1, drain_inc=pitch << segments_log2,
                             **{stream + "_inc": BLOCK_WORDS})],
                       (a, b), first, (row0, rows), **dict(fields, reduce_lanes=g, pair=0))
    out = bench.output(rows * pitch << segments_log2)
    levels = [dict(trip=2, slot_inc=1, **{stream + "_inc": 2 * BLOCK_WORDS}),
              dict(trip=rows, row_inc=1, drain_inc=pitch << segments_log2,
                   **{stream + "_inc": BLOCK_WORDS // 4})]
    bench.contract(levels, (a, b), out, (row0, rows), pair=1, accumulate=int(accumulate),
                   **fields)


@case
def tiling_pair(seed):
    """PAIR in WS and IS at g = 1 to 7 and p = 0, 2 and 7 - g, with ACCUMULATE and segments."""
    bench = Bench("tiling_pair", seed)
    configs = [(WS, 1, 6), (IS, 1, 0), (WS, 2, 2), (IS, 3, 4), (WS, 4, 0), (IS, 5, 2),
               (WS, 6, 1), (IS, 7, 0), (WS, 2, 5), (IS, 1, 2)]
    for n, (mode, g, p) in enumerate(configs):
        pair_job(bench, mode, g, p, fp32=n % 2 == 0, accumulate=n % 3 == 1)
    pair_job(bench, WS, 1, 6, segments_log2=2)
    pair_job(bench, IS, 1, 0, fp32=True, segments_log2=3, accumulate=True)
    return bench.run()


# One illegal CONTRACT for each new rule, each after a reset, checked in the error record


def tiling_illegal_variants(s, lay):
    a, load_a = lay.matrix(fp.random_bf16(s.rng, (32, 8)), alloc_rows=32)
    out, load_out = lay.output(16, 8, False, pitch=1)
    base = dict(mode=WS, drain=1, a_addr=a.base, b_addr=a.base, a_rows=1, a_cols=8, b_rows=1,
                b_cols=8, out_lanes=8, drain_pitch=1, drain_addr=out.base, r0=a.region(),
                w0=fm.acc_region(0, 1), w1=out.region())
    pair = dict(pair=1, reduce_lanes=1, reduce_pos=6)
    rules = [
        ("A pattern 6", {}, dict(a_pattern=6)),
        ("B pattern 7", {}, dict(b_pattern=7)),
        ("band L + S above 7", {}, dict(a_pattern=fm.BAND, a_group=3, a_skip=5)),
        ("grid L + S above 7", {}, dict(b_pattern=fm.GRID, b_group=7, b_skip=1)),
        ("w3 group and w7 lanes both set", {}, dict(reduce=1, reduce_lanes=1, reduce_pos=6)),
        ("p + g above 7", {}, dict(reduce_lanes=7, reduce_pos=2, out_lanes=1)),
        ("p not 0, 2 or 7 - g", {}, dict(reduce_lanes=2, reduce_pos=3)),
        ("output lanes above the segment", {}, dict(segments_log2=2, out_lanes=40)),
        ("last segment past the row", {}, dict(segments_log2=1, out_lanes=8, lane_offset=8)),
        ("segment not whole BF16 words", {}, dict(segments_log2=1, out_lanes=4)),
        ("segment not whole FP32 words", {}, dict(segments_log2=1, out_lanes=6,
                                                  drain_fmt=fm.FMT_FP32, drain_pitch=2)),
        ("segments overlap", {}, dict(segments_log2=1, out_lanes=16, drain_pitch=1)),
        ("segments wrap onto each other", {}, dict(segments_log2=2, drain_pitch=0x5556)),
        ("PAIR without a reduction", dict(trip=2), dict(pair=1)),
        ("PAIR over a trip of 3", dict(trip=3), pair),
        ("PAIR over ACC_REDUCE", dict(trip=2, acc_reduce=1), pair),
        ("PAIR over PE_REDUCE", dict(trip=2, pe_reduce=1), pair),
        ("PAIR with a row increment", dict(trip=2, row_inc=1), pair),
        ("PAIR with a lane-offset increment", dict(trip=2, lane_off_inc=1), pair),
        ("PAIR with a drain increment", dict(trip=2, drain_inc=1), pair),
        ("PAIR with an output tail", dict(trip=2, out_tail=1), pair),
        ("PAIR in OS", dict(trip=2), dict(pair, mode=OS)),
    ]
    variants = []
    for title, level, extra in rules:
        fields = dict(base)
        fields.update(extra)
        variants.append((title, [fm.loop(0, **(level or dict(trip=1)))],
                         fm.contract(**fields)))
    return variants, load_a + load_out


@case
def tiling_illegal(seed):
    """Every illegal-command rule of the tiling fields, each behind legal work and a reset."""
    s = Session("tiling_illegal", seed)
    lay = fp.Layout(s, 0x0100_0000)
    variants, setup = tiling_illegal_variants(s, lay)
    first = True
    for title, loops, words in variants:
        if not first:
            s.reset()
        s.mark("illegal: " + title)
        start(s, fm.IRQ_ERROR, tail=s.head)
        load, store, _ = copy_job(s, lay, 48)
        s.push(setup + [load, store] + loops + [words, store])
        s.kick()
        assert s.model.reg["ERR_CODE"] == fm.ERR_ILLEGAL_FIELD, title
        wait_stop(s)
        first = False
    s.end()
    return s


# Random legal mixes of every tiling field, drawn until the command is legal


def mix_job(bench, rng):
    while True:
        mode = int(rng.choice([OS, WS, IS]))
        fields = dict(mode=mode)
        for side in "ab":
            rows_log2 = int(rng.integers(0, 5))
            pattern = int(rng.integers(0, 6))
            group = int(rng.integers(0, 8))
            skip = int(rng.integers(0, 8 - group)) if pattern >= fm.BAND else 0
            fields.update({side + "_rows_log2": rows_log2, side + "_pattern": pattern,
                           side + "_group": group, side + "_skip": skip,
                           side + "_transpose": int(rng.choice([0, rows_log2, rng.integers(0, 8)])),
                           side + "_offset": int(rng.integers(0, fm.LANES)),
                           side + "_stride": BLOCK_WORDS >> rows_log2,
                           side + "_rows": int(rng.integers(1, (1 << rows_log2) + 1)),
                           side + "_cols": int(rng.integers(1, (fm.LANES >> rows_log2) + 1))})
        g = int(rng.integers(0, 8))
        p = int(rng.choice([0, 2, 7 - g]))
        if g and p + g > 7:
            continue
        pair = int(mode != OS and g > 0 and rng.random() < 0.4)
        fp32 = bool(rng.random() < 0.5)
        per_word = 4 if fp32 else 8
        segments_log2 = int(rng.integers(0, 4))
        width = fm.LANES >> (g + segments_log2)
        if segments_log2 and (width == 0 or width % per_word):
            segments_log2 = 0
            width = fm.LANES >> g
        if segments_log2:
            out_lanes = per_word * int(rng.integers(1, width // per_word + 1))
        else:
            out_lanes = int(rng.integers(1, width + 1))
        last = (width << segments_log2) - width + out_lanes
        lane_offset = int(rng.integers(0, (fm.LANES - last) // 8 + 1))
        pitch = fp.ceil_div(out_lanes, per_word) + int(rng.integers(0, 3))
        fields.update(reduce_lanes=g, reduce_pos=p if g else 0, pair=pair,
                      segments_log2=segments_log2, out_lanes=out_lanes,
                      lane_offset=lane_offset, drain_pitch=pitch,
                      drain_fmt=fm.FMT_FP32 if fp32 else fm.FMT_BF16)
        model = fm.Model()
        model.execute(0, fm.loop(0, 2))
        if model.illegal(fm.OP_CONTRACT, fm.contract(**fields)) == 0:
            break
    a = bench.area(6 * BLOCK_WORDS)
    b = bench.area(6 * BLOCK_WORDS)
    fields.update(a_addr=a.base, b_addr=b.base)
    segments = 1 << segments_log2
    stream = "a" if mode == WS else "b"
    held = "b" if mode == WS else "a"
    if mode == OS:
        span = 4 * segments * pitch
        out = bench.output(2 * span)
        levels = [dict(trip=2, pe_reduce=1, a_inc=BLOCK_WORDS, b_inc=BLOCK_WORDS,
                       a_off_inc=int(rng.integers(0, fm.LANES))),
                  dict(trip=2, slot_inc=1, row_inc=4, drain_inc=span,
                       b_off_inc=int(rng.integers(0, fm.LANES)))]
        bench.contract(levels, (a, b), out, (bench.rows(8), 8), **fields)
        return
    pre = dict(fields, preload=1, pair=0)
    bench.contract([dict(trip=4, pe_inc=1, **{held + "_inc": BLOCK_WORDS // 2}),
                    dict(trip=2, slot_inc=1, **{held + "_inc": 2 * BLOCK_WORDS})], (a, b),
                   None, None, **pre)
    span = segments * pitch
    out = bench.output(3 * span)
    rows = dict(trip=3, row_inc=1, drain_inc=span, a_off_inc=int(rng.integers(0, fm.LANES)),
                **{stream + "_inc": BLOCK_WORDS // 2})
    levels = [dict(trip=2, slot_inc=1, **{stream + "_inc": 2 * BLOCK_WORDS}), rows]
    if not pair:
        levels[0]["acc_reduce"] = 1
    bench.contract(levels, (a, b), out, (bench.rows(3), 3), **fields)


@case
def tiling_mix(seed):
    """Random legal mixes of routes, reductions, PAIR and drain segments in every mode."""
    bench = Bench("tiling_mix", seed)
    rng = np.random.default_rng(1000 + seed)
    for _ in range(40):
        mix_job(bench, rng)
    return bench.run()
