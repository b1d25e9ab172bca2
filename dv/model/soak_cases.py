"""Random soak: legal streams of every command kind, run against the reference model."""

import numpy as np

import fnp_model as fm
import fnp_plan as fp
import fnp_vector as fv
import fnp_watch as fw
from cases import IS, OS, WS, build_contraction, case, padded, prefill, start
from vector_cases import (B2B_ADAMW_P, BF16, ELEMENTWISE_FORMATS, FP32, INT8, OPTIMIZER_FORMATS,
                          SHAPES, Arena, OpsBuilder, b2b_command, b2b_params, finish_nan,
                          random_values, umem_tensor_of, vec)

BATCHES = 3
# The seeds seen ran 9,700 to 52,000 cycles, so a hang ends here and not at the
# wall-clock limit of the test
WATCHDOG = 200000
JOBS_PER_BATCH = (5, 9)
UMEM_START = 0x0400
UMEM_LIMIT = 0xF000
ACC_LIMIT = fm.ACC_ROWS
CTRL_ENABLE = 1
CTRL_COUNTER_CLEAR = 4
# Draws of soak_vector come from this stream of its seed
RUN_STREAM = 1


class Batch:
    """Places of one batch: unified-memory words and accumulation rows, both reused by
    the next batch once this one's closing barrier has retired."""

    def __init__(self, s, lay):
        self.s = s
        self.lay = lay
        self.rng = s.rng
        lay.umem = UMEM_START
        self.acc_next = 0
        self.plans = []

    def acc_rows(self, rows):
        rows = 16 * fp.ceil_div(rows, 16)
        if self.acc_next + rows > ACC_LIMIT:
            raise Full()
        row = self.acc_next
        self.acc_next += rows
        return row

    def room(self, words):
        if self.lay.umem + words > UMEM_LIMIT:
            raise Full()


class Full(Exception):
    """The batch has no room left for a job."""


# Contractions


def contraction_spec(rng):
    """A random legal (mode, A layout, B layout, M, N, K, reduce, FP32 drain)."""
    mode = int(rng.choice((OS, WS, IS)))
    fp32 = bool(rng.random() < 0.5)
    if rng.random() < 0.15:
        K = int(rng.integers(20, 160))
        if mode == OS:
            return (OS, "mk", "nk", int(rng.integers(1, 17)), int(rng.integers(1, 5)), K,
                    int(rng.integers(1, 6)), fp32)
        inner = int(rng.integers(1, 17))
        M, N = (int(rng.integers(1, 24)), inner) if mode == WS else (inner, int(rng.integers(1, 24)))
        return (mode, "mk", "nk", M, N, K, 5, True)
    a_layout = str(rng.choice(("mk", "km")))
    b_layout = str(rng.choice(("kn", "nk")))
    M, N, K = int(rng.integers(1, 40)), int(rng.integers(1, 40)), int(rng.integers(1, 72))
    # The held operand of a stationary mode fits one block row when it is K-last
    if mode == WS and b_layout == "nk":
        N = min(N, 16)
    if mode == IS and a_layout == "mk":
        M = min(M, 16)
    return (mode, a_layout, b_layout, M, N, K, 0, fp32)


def acc_rows_of(spec):
    mode, a_layout, b_layout, M, N, K, reduce, fp32 = spec
    if mode == OS:
        return 16 * fp.ceil_div(M, 16)
    outer = M if mode == WS else N
    inner = N if mode == WS else M
    if reduce:
        return outer * fp.ceil_div(inner, 4)
    stream_k_last = (a_layout if mode == WS else b_layout) in ("mk", "nk")
    return fp.outer_padded(outer, stream_k_last)


def contraction_job(batch, follow):
    """One contraction, its loads and the store of its drained output. With follow, a
    VECTOR reads the drained output or rewrites A in place first, or A is reloaded and
    the contraction repeated, so the job carries a dependency through the unified memory."""
    s, lay, rng = batch.s, batch.lay, batch.rng
    spec = contraction_spec(rng)
    batch.room(4096)
    row0 = batch.acc_rows(acc_rows_of(spec))
    lay.garbage = "nan" if rng.random() < 0.3 else "finite"
    plan, loads, stores = build_contraction(s, lay, spec, row0)
    groups = [[words] for words in loads]
    kind = str(rng.choice(("plain", "read output", "scale A", "reload A"))) if follow else "plain"
    if kind == "scale A":
        groups += scale_in_place(batch, plan.a)
    groups.append(plan.commands)
    if kind == "plain":
        batch.plans.append(plan)
    elif kind == "read output":
        batch.plans.append(plan)
        groups += read_output(batch, plan)
    elif kind == "reload A":
        groups += reload_and_repeat(batch, plan, spec)
    groups += [[words] for words in stores]
    return groups


def scale_in_place(batch, matrix):
    """SCALE of the stored A rows in place, ahead of the contraction that reads them."""
    scalar = fv.f32_bits(float(batch.rng.choice((0.5, -2.0, 0.25, 3.0))))
    p = int(batch.rng.integers(0, 15))
    values = [int(v) for v in batch.rng.integers(0, 1 << 32, 15, dtype=np.uint64)]
    values[p] = scalar
    tensor = umem_tensor_of(matrix, matrix.rows, matrix.cols, BF16)
    return [[fm.param(values), vec(fv.SCALE, matrix.rows, matrix.cols, p, x=tensor, z=tensor)]]


def read_output(batch, plan):
    """A VECTOR on the drained output into an arena of its own, and the arena's store."""
    s, lay, rng = batch.s, batch.lay, batch.rng
    c = plan.c
    rows = plan.acc_map[0].shape[0]
    cols = plan.acc_map[0].shape[1]
    fmt = FP32 if c.per_word == 4 else BF16
    source = umem_tensor_of(c, rows, cols, fmt)
    arena = Arena(s, lay.take_umem(rows * 16 + 64), rows * 16 + 64)
    op = int(rng.choice((fv.COPY, fv.QUANT, fv.SQRT, fv.ADD)))
    if op == fv.QUANT:
        z = arena.tensor(rows, cols, INT8)
        scales = arena.tensor(rows, cols, FP32, elements=fv.ceil_div(cols, 32))
        words = vec(fv.QUANT, rows, cols, x=source, z=z, z2=scales)
    elif op == fv.ADD:
        z = arena.tensor(rows, cols, int(rng.choice((BF16, FP32, INT8))))
        words = vec(fv.ADD, rows, cols, x=source, y=source, z=z)
    else:
        z = arena.tensor(rows, cols, int(rng.choice((BF16, FP32, INT8))))
        words = vec(op, rows, cols, x=source, z=z)
    return [[arena.load(lay)], [words], [arena.store(lay)]]


def reload_and_repeat(batch, plan, spec):
    """New values over A after the contraction has read it, and the same contraction
    again into a second output and other accumulation rows."""
    s, lay, rng = batch.s, batch.lay, batch.rng
    a = plan.a
    values = fp.random_bf16(rng, (a.rows, a.cols))
    source = lay.take_dram(values.size * 2)
    s.place_bf16(source, values.reshape(-1))
    reload = fm.dma_load(source, a.base, a.cols * 2, counts=(a.rows, 1, 1),
                         umem_strides=(a.pitch, 0, 0), dram_strides=(a.cols * 2, 0, 0))
    mode, a_layout, b_layout, M, N, K, reduce, fp32 = spec
    out_rows, out_cols = (N, M) if mode == IS else (M, N)
    c, load_c = lay.output(padded(out_rows) - 16, out_cols, fp32)
    row0 = batch.acc_rows(acc_rows_of(spec))
    if mode == OS:
        again = fp.plan_os(a, a_layout, plan.b, b_layout, c, row0=row0, reduce=reduce, fp32=fp32)
    else:
        again = fp.plan_stationary(mode, a, a_layout, plan.b, b_layout, c, row0=row0,
                                   reduce=reduce, fp32=fp32)
    return [[words] for words in load_c] + [[reload], again.commands, [lay.store(c)]]


# DMA


def dma_shape(rng, row_bytes):
    """Counts and strides of a strided transfer. Rows may meet in DRAM beats, and now
    and then a later row overwrites part of an earlier one."""
    words = fp.ceil_div(row_bytes, 16)
    counts = (int(rng.integers(1, 7)), int(rng.integers(1, 4)), int(rng.integers(1, 3)))
    u1 = words + int(rng.choice((0, 0, 1, 3))) - (1 if rng.random() < 0.1 and words > 1 else 0)
    u2 = u1 * counts[0] + int(rng.integers(0, 3))
    u3 = u2 * counts[1] + int(rng.integers(0, 3))
    gap = int(rng.choice((0, 0, 1, 7, 16, 33, 200)))
    d1 = row_bytes + gap
    d2 = d1 * counts[0] + int(rng.choice((0, 5, 64)))
    d3 = d2 * counts[1] + int(rng.choice((0, 3, 4096)))
    return counts, (u1, u2, u3), (d1, d2, d3)


def extent(row_bytes, counts, strides):
    return row_bytes + sum((n - 1) * d for n, d in zip(counts, strides))


def dma_job(batch, follow):
    """A strided, unaligned load, a store of the same rows at another DRAM shape and, with
    follow, a reload of the stored bytes and a store of those, so that a load reads what
    an earlier store of the batch wrote."""
    s, lay, rng = batch.s, batch.lay, batch.rng
    row_bytes = int(rng.choice((int(rng.integers(1, 48)), int(rng.integers(48, 600)))))
    counts, ustrides, dstrides = dma_shape(rng, row_bytes)
    words = fp.ceil_div(row_bytes, 16) + sum((n - 1) * u for n, u in zip(counts, ustrides))
    batch.room(words + 16)
    word = lay.take_umem(words)
    high = rng.random() < 0.2
    src_extent = extent(row_bytes, counts, dstrides)
    src = (0x01_0000_0000 if high else 0) + lay.take_dram(src_extent + 64) + int(rng.integers(0, 32))
    s.place(src, s.random_bytes(src_extent))
    load = fm.dma_load(src, word, row_bytes, counts=counts, umem_strides=ustrides,
                       dram_strides=dstrides)
    _, _, store_dstrides = dma_shape(rng, row_bytes)
    dst_extent = extent(row_bytes, counts, store_dstrides)
    dst = lay.take_dram(dst_extent + 256) + 64 + int(rng.integers(0, 32))
    prefill(s, dst, dst_extent)
    store = fm.dma_store(dst, word, row_bytes, counts=counts, umem_strides=ustrides,
                         dram_strides=store_dstrides)
    groups = [[load], [store]]
    if follow:
        batch.room(fp.ceil_div(dst_extent, 16) + 16)
        again = lay.take_umem(fp.ceil_div(dst_extent, 16) + 1)
        final = lay.take_dram(dst_extent + 256) + 64 + int(rng.integers(0, 32))
        prefill(s, final, dst_extent)
        groups += [[fm.dma_load(dst, again, dst_extent)], [fm.dma_store(final, again, dst_extent)]]
    return groups


# Vector unit


def vector_job(batch, follow):
    """A few random VECTOR commands on an arena of random tensors, in place now and then,
    with quantization and optimizer steps among them, and the store of the whole arena.
    With follow, the codes and scales of a QUANT go through a DEQUANT behind it."""
    s, lay, rng = batch.s, batch.lay, batch.rng
    words = 0x600
    batch.room(words)
    arena = Arena(s, lay.take_umem(words), words)
    builder = OpsBuilder(s, arena)
    builder.count = int(rng.integers(0, 7))
    for _ in range(int(rng.integers(2, 6 if follow else 4))):
        pick = rng.random()
        try:
            if pick < 0.5:
                op = int(rng.integers(0, fv.QUANT))
                _, formats, out_fmt = ELEMENTWISE_FORMATS[int(rng.integers(len(ELEMENTWISE_FORMATS)))]
                builder.elementwise(op, formats, out_fmt, bool(rng.random() < 0.4))
            elif pick < 0.65:
                x, codes, scales = builder.quant(int(rng.choice((BF16, FP32))))
                if follow:
                    back = arena.tensor(x.rows, x.elements, int(rng.choice((BF16, FP32))))
                    builder.commands.append(vec(fv.DEQUANT, x.rows, x.elements, x=codes, y=scales,
                                                z=back))
            elif pick < 0.8:
                builder.dequant(int(rng.choice((BF16, FP32))))
            else:
                op = int(rng.choice((fv.SGD, fv.ADAMW)))
                _, formats = OPTIMIZER_FORMATS[int(rng.integers(len(OPTIMIZER_FORMATS)))]
                builder.optimizer(op, formats, bool(rng.random() < 0.6))
        except fm.CaseError:
            break
    if not builder.commands:
        return []
    groups = [[arena.load(lay)]]
    pending = []
    for words in builder.commands:
        pending.append(words)
        if words[0] & 0xF == fm.OP_VECTOR:
            groups.append(pending)
            pending = []
    groups.append([arena.store(lay)])
    return groups


# Runs of vector commands

RUN_WORDS = 0x1400
RUN_LENGTH = (4, 11)
# Odds of repeating an ADAMW or a QUANT, and else of an ADAMW, a QUANT or a short
# operation
RUN_REPEAT = 0.5
RUN_PICK = (0.35, 0.35, 0.3)
# Half of the runs begin with a long ADAMW or QUANT, so that the commands behind it
# are in the unit when the walker picks the next one, at any memory latency
RUN_LEAD = 0.5
RUN_LEAD_ROWS = (2, 7)
RUN_LEAD_COLUMNS = (64, 100, 192, 256)


def run_kinds(rng, count):
    """Operations of a run: ADAMW and QUANT in runs of their own, with a short operation
    between them now and then."""
    kinds = []
    for _ in range(count):
        if kinds and kinds[-1] in ("adamw", "quant") and rng.random() < RUN_REPEAT:
            kinds.append(kinds[-1])
        else:
            kinds.append(str(rng.choice(("adamw", "quant", "short"), p=RUN_PICK)))
    return kinds


def run_command(s, arena, kind, rows, cols, quants, adamws):
    """An ADAMW, a QUANT, or a short elementwise operation, DEQUANT or SGD step, on new
    tensors. Scalars come from the run's PARAM."""
    rng = s.rng
    in_place = bool(rng.random() < 0.4)
    if kind == "adamw":
        _, formats = OPTIMIZER_FORMATS[int(rng.integers(len(OPTIMIZER_FORMATS)))]
        words, tensors = b2b_command(s, arena, fv.ADAMW, rows, cols, formats, in_place)
        adamws.append(tensors)
        return words
    if kind == "quant":
        formats = dict(x=int(rng.choice((BF16, FP32))), z=INT8)
        words, tensors = b2b_command(s, arena, fv.QUANT, rows, cols, formats)
        quants.append(tensors)
        return words
    pick = rng.random()
    if pick < 0.7:
        op = int(rng.integers(0, fv.QUANT))
        _, inputs, out_fmt = ELEMENTWISE_FORMATS[int(rng.integers(len(ELEMENTWISE_FORMATS)))]
        formats = {name: inputs(i) for i, name in enumerate(fv.OPS[op][1])}
        formats["out"] = out_fmt
    elif pick < 0.85:
        op = fv.DEQUANT
        formats = dict(x=INT8, out=int(rng.choice((BF16, FP32))))
    else:
        op = fv.SGD
        _, formats = OPTIMIZER_FORMATS[int(rng.integers(len(OPTIMIZER_FORMATS)))]
    words, _ = b2b_command(s, arena, op, rows, cols, formats, in_place)
    return words


def dependent_command(s, arena, quants, adamws):
    """A DEQUANT of a QUANT's codes and scales, a QUANT of an ADAMW's new weights, or an
    ADAMW in place on an ADAMW's weights and moments with a new gradient."""
    rng = s.rng
    picks = (["dequant"] if quants else []) + (["quant", "adamw"] if adamws else [])
    pick = str(rng.choice(picks))
    if pick == "dequant":
        source = quants[int(rng.integers(len(quants)))]
        x = source["x"]
        back = arena.tensor(x.rows, x.elements, int(rng.choice((BF16, FP32))))
        return vec(fv.DEQUANT, x.rows, x.elements, x=source["z"], y=source["z2"], z=back)
    earlier = adamws[int(rng.integers(len(adamws)))]
    weights = earlier["z"]
    rows, cols = weights.rows, weights.elements
    if pick == "quant":
        codes = arena.tensor(rows, cols, INT8, extra=1)
        scales = arena.tensor(rows, cols, FP32, elements=fv.ceil_div(cols, 32))
        return vec(fv.QUANT, rows, cols, x=weights, z=codes, z2=scales)
    fmt = int(rng.choice((BF16, FP32)))
    gradient = arena.tensor(rows, cols, fmt, values=random_values(rng, fmt, (rows, cols), 0.1))
    u, v = earlier["z2"], earlier["z3"]
    return vec(fv.ADAMW, rows, cols, B2B_ADAMW_P, x=weights, y=gradient, u=u, v=v, z=weights,
               z2=u, z3=v)


def vector_run_job(batch, follow):
    """Four to ten VECTOR commands of small shapes on one arena, behind the arena's load,
    so that the scoreboard fills while the load is in flight and the unit then holds
    several of them at once. ADAMW and QUANT come in runs, with short operations among
    them, so the unit starts commands out of queue order. Half of the runs begin with a
    long ADAMW or QUANT. The run goes into the stream whole or in two or three pieces,
    each behind a PARAM that holds the scalars of all its commands, so that the fetch
    brings the commands faster than with a PARAM each. With follow, one command
    depends on an earlier one of the run."""
    s, lay, rng = batch.s, batch.lay, batch.rng
    batch.room(RUN_WORDS)
    arena = Arena(s, lay.take_umem(RUN_WORDS), RUN_WORDS)
    kinds = run_kinds(rng, int(rng.integers(*RUN_LENGTH)))
    depend = int(rng.integers(1, len(kinds))) if follow else None
    quants, adamws = [], []
    commands = []
    try:
        if rng.random() < RUN_LEAD:
            rows = int(rng.integers(*RUN_LEAD_ROWS))
            cols = int(rng.choice(RUN_LEAD_COLUMNS))
            commands.append(run_command(s, arena, str(rng.choice(("adamw", "quant"))), rows,
                                        cols, quants, adamws))
        for position, kind in enumerate(kinds):
            if position == depend and (quants or adamws):
                commands.append(dependent_command(s, arena, quants, adamws))
            else:
                rows, cols = SHAPES[int(rng.integers(len(SHAPES)))]
                commands.append(run_command(s, arena, kind, rows, cols, quants, adamws))
    except fm.CaseError:
        pass
    if not commands:
        return []
    cuts = []
    if len(commands) > 1:
        cuts = sorted(set(int(c) for c in rng.integers(1, len(commands), int(rng.integers(0, 3)))))
    groups = [[arena.load(lay)]]
    for low, high in zip([0] + cuts, cuts + [len(commands)]):
        groups.append([b2b_params(rng)] + commands[low:high])
    groups.append([arena.store(lay)])
    return groups


# Streams


def filler(rng):
    """A command between jobs that must change no result: a NOP, a barrier, a LOOP or a
    PARAM (every contraction loads its own levels and every scalar VECTOR its own PARAM)
    or a CONFIG (every command of the soak names its formats directly)."""
    pick = rng.random()
    if pick < 0.2:
        return fm.nop()
    if pick < 0.45:
        return fm.barrier(irq=False)
    if pick < 0.7:
        return fm.loop(int(rng.integers(0, fm.LOOP_LEVELS)), int(rng.integers(1, 1 << 16)),
                       a_inc=int(rng.integers(0, 1 << 16)), b_inc=int(rng.integers(0, 1 << 16)),
                       row_inc=int(rng.integers(0, 512)), slot_inc=int(rng.integers(0, 4)))
    if pick < 0.85:
        return fm.param([int(v) for v in rng.integers(0, 1 << 32, 15, dtype=np.uint64)])
    fields = [int(v) for v in rng.integers(0, 3, 4)]
    return fm.config(fields[0] | fields[1] << 2 | fields[2] << 4 | fields[3] << 6)


MAKERS = (contraction_job, contraction_job, dma_job, vector_job)


def interleave(rng, jobs):
    """Merge the jobs' groups in a random order that keeps each job's own order, with
    filler commands between groups. A group (LOOPs and their CONTRACT, a PARAM and its
    VECTOR) is never split."""
    jobs = [list(job) for job in jobs if job]
    stream = []
    while jobs:
        pick = int(rng.integers(len(jobs)))
        stream += jobs[pick].pop(0)
        if not jobs[pick]:
            jobs.pop(pick)
        if rng.random() < 0.2:
            stream.append(filler(rng))
    return stream


def build_batch(s, lay, makers):
    batch = Batch(s, lay)
    jobs = []
    for _ in range(int(s.rng.integers(*JOBS_PER_BATCH))):
        maker = makers[int(s.rng.integers(len(makers)))]
        try:
            jobs.append(maker(batch, bool(s.rng.random() < 0.5)))
        except Full:
            break
    return batch, interleave(s.rng, jobs)


def watch_vectors(s, stream, touched):
    """Let the vector-unit monitor note the start of every VECTOR of the batch whose
    inputs no other VECTOR of the case reads or writes before it or beside it, so that
    the first read of those words is its own. touched holds the words of the VECTOR
    commands of earlier batches and takes those of this one."""
    vectors = [fv.Vector(words, s.model.resolve) for words in stream
               if words[0] & 0xF == fm.OP_VECTOR]
    spans = [umem_spans(command.reads + command.writes) for command in vectors]
    for number, command in enumerate(vectors):
        others = touched + [span for k in range(len(vectors)) if k != number
                            for span in spans[k]]
        if not any(low <= other_high and other_low <= high
                   for low, high in umem_spans(command.reads)
                   for other_low, other_high in others):
            s.watch_vector(command.words)
    touched += [span for command_spans in spans for span in command_spans]


def umem_spans(regions):
    return [(base, base + length - 1) for space, base, length in regions
            if space == fm.SPACE_UMEM]


def soak_run(s, makers):
    lay = fp.Layout(s, 0x0100_0000)
    touched = []
    start(s)
    for number in range(BATCHES):
        batch, stream = build_batch(s, lay, makers)
        watch_vectors(s, stream, touched)
        s.mark("soak batch %d, %d commands" % (number, len(stream)))
        s.write("CTRL", CTRL_ENABLE | CTRL_COUNTER_CLEAR)
        first = len(s.model.contract_log)
        s.run(stream)
        steps = sum(entry["compute_steps"] for entry in s.model.contract_log[first:])
        s.read("MAC_BUSY_LO", steps)
        s.read("MAC_BUSY_HI", 0)
        s.read("RING_TAIL")
        s.read("PREC")
        for plan in batch.plans:
            plan.check(s.model)
    s.read("IRQ_STATUS", s.model.reg["IRQ_STATUS"], fm.IRQ_ERROR | fm.IRQ_NAN)
    s.meta["watchdog"] = WATCHDOG
    return finish_nan(s)


def soak_session(name, seed, rng):
    """A session with the vector-unit monitor, which notes the commands the unit holds
    and the start of the watched ones, and without the burst monitor."""
    s = fw.WatchSession(name, seed, latency=int(rng.choice((20, 100, 250, 400))),
                        backpressure=int(rng.choice((0, 10, 20, 40))))
    s.burst_watch = False
    s.vpu_watch = {"aborts": 0}
    s.meta["ooo"] = int(rng.integers(0, 3))
    return s


@case
def soak(seed):
    """Random legal command streams of every kind with dependencies through shared
    regions, in a few batches, every stored byte and the fixed registers checked."""
    rng = np.random.default_rng(seed)
    return soak_run(soak_session("soak", seed, rng), MAKERS)


@case
def soak_vector(seed):
    """The soak with runs of VECTOR commands added, a third of the jobs, so that the
    vector unit often holds several independent commands and starts them out of queue
    order. Its draws are apart from those of the soak of the same seed."""
    rng = np.random.default_rng((seed, RUN_STREAM))
    s = soak_session("soak_vector", seed, rng)
    s.rng = rng
    return soak_run(s, MAKERS + (vector_run_job, vector_run_job))
