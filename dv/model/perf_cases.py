"""Performance cases. Each also checks its results bit for bit through DRAM."""

import numpy as np

import fnp_model as fm
import fnp_plan as fp
import fnp_tiling as ft
import fnp_vector as fv
import vector_cases as vc
from cases import IS, OS, WS, build_contraction, case, copy_job, finish, start
from cases import traffic_to_abort
from fnp_case import Session

CTRL_ENABLE = 1 << 0
CTRL_COUNTER_CLEAR = 1 << 2
COUNTERS = (("CYCLES", "cycles"), ("MAC_BUSY", "mac_busy"), ("CONFLICT", "conflict"),
            ("DMA_STALL", "dma_stall"))


def resident_session(name, seed, latency=250, **kwargs):
    """Session for work on resident operands.

    The memory answers in order and without backpressure, so that two runs of the same
    work see the same command fetches and their cycles can be compared. The streaming
    case keeps the default memory. A case whose commands are too short to hide the
    command fetch behind them takes a shorter memory latency.
    """
    s = Session(name, seed, latency=latency, backpressure=0, **kwargs)
    s.meta["ooo"] = 0
    return s


def measure(s, label, commands):
    """Run commands between a counter clear and a barrier, then print the four counters.

    The clear is written just before RING_HEAD, so the window holds the fetch of the
    first commands as well as the work. The model's MAC count goes into perf.txt.
    """
    s.push(list(commands) + [fm.barrier(irq=True)])
    s.write("CTRL", CTRL_ENABLE | CTRL_COUNTER_CLEAR)
    first = len(s.model.contract_log)
    budget = s.kick()
    s.wait_irq(budget)
    for name, suffix in COUNTERS:
        s.print_counter(name, label + "_" + suffix)
    s.read("IRQ_STATUS", fm.IRQ_BARRIER, fm.IRQ_BARRIER)
    s.write("IRQ_STATUS", fm.IRQ_BARRIER)
    s.model.reg["IRQ_STATUS"] &= ~fm.IRQ_BARRIER
    s.read("BARRIER_INDEX")
    s.read("ERR_CODE")
    log = s.model.contract_log[first:]
    s.figure(label + "_macs", sum(entry["macs"] for entry in log))
    s.figure(label + "_steps", sum(entry["compute_steps"] for entry in log))


# Utilization


def dense_case(name, seed, shapes):
    """OS contractions with every operand loaded before the measured window."""
    s = resident_session(name, seed)
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0000)
    plans, loads, stores = [], [], []
    row0 = 0
    for a_layout, b_layout, M, N, K in shapes:
        plan, load, store = build_contraction(s, lay, (OS, a_layout, b_layout, M, N, K, 0, False),
                                              row0)
        row0 = (row0 + 16 * fp.ceil_div(M, 16)) % fm.ACC_ROWS
        plans.append(plan)
        loads += load
        stores += store
    start(s)
    s.mark(name + " operands")
    s.run(loads)
    for (a_layout, b_layout, M, N, K), plan in zip(shapes, plans):
        label = "%s_%s" % (a_layout, b_layout)
        s.mark("%s %dx%dx%d" % (label, M, N, K))
        measure(s, label, plan.commands)
    s.run(stores)
    s.errors = [plan.check(s.model) for plan in plans]
    return finish(s)


@case
def perf_dense(seed):
    """One dense OS contraction, 128 x 128 x 256, K-last A and K-major B."""
    return dense_case("perf_dense", seed, [("mk", "kn", 128, 128, 256)])


@case
def perf_transpose(seed):
    """The same contraction with a K-last (transposed fetch) and an M-last A operand."""
    return dense_case("perf_transpose", seed, [("mk", "kn", 64, 128, 128),
                                               ("km", "kn", 64, 128, 128)])


# Bank conflicts


STRIDE_A = 0x0000
STRIDE_B = 0x2000
STRIDE_AREA = 4096 + 16
STRIDE_OUT = 0x4000
STRIDE_BLOCKS = 64
SUBSET_STRIDES = (1, 2, 3, 4, 7, 8, 16, 17, 31, 32, 33, 64)


def stride_contract(window, stride, transposed, steps):
    """OS contraction that fetches a new A and a new B block at every step.

    Plain: each block is 16 consecutive words, and successive blocks are one row stride
    apart, as in an M-last operand. Transposed: each block is 16 rows of one word at the
    row stride, read through the transpose layer, and successive blocks are one word
    apart, as in a K-last operand. Level 0 goes round the four slots and hold entries,
    level 1 walks on through 64 blocks and level 2 walks them again, so every step
    fetches and no step waits for the adder of the step before.
    """
    rows_log2 = 4 if transposed else 0
    fields = {}
    for side, base in (("a", STRIDE_A), ("b", STRIDE_B)):
        fields.update({side + "_addr": base, side + "_stride": stride,
                       side + "_rows_log2": rows_log2, side + "_transpose": rows_log2,
                       side + "_pattern": fm.IDENTITY, side + "_rows": 1 << rows_log2,
                       side + "_cols": fm.LANES >> rows_log2})
    step_inc = 1 if transposed else stride
    # Rows are reused every 32 windows. Each window has its own drain area.
    row = (16 * window) % fm.ACC_ROWS
    drain = STRIDE_OUT + 256 * window
    return [
        fm.loop(0, 4, a_inc=step_inc, b_inc=step_inc, a_hold_inc=1, b_hold_inc=1, slot_inc=1,
                row_inc=4, drain_inc=64),
        fm.loop(1, STRIDE_BLOCKS // 4, pe_reduce=1, a_inc=4 * step_inc, b_inc=4 * step_inc),
        fm.loop(2, steps // STRIDE_BLOCKS, pe_reduce=1),
        fm.contract(mode=OS, drain=1, depth=3, row=row, drain_addr=drain, drain_pitch=16,
                    out_lanes=fm.LANES, r0=fm.umem_region(STRIDE_A, STRIDE_AREA),
                    r1=fm.umem_region(STRIDE_B, STRIDE_AREA), w0=fm.acc_region(row, 16),
                    w1=fm.umem_region(drain, 256), **fields),
    ]


def stride_case(name, seed, strides, steps):
    s = resident_session(name, seed)
    lay = fp.Layout(s, 0x0100_0000)
    loads = []
    for base in (STRIDE_A, STRIDE_B):
        source = lay.take_dram(STRIDE_AREA * 16)
        s.place_bf16(source, lay.background(STRIDE_AREA * 8))
        loads.append(fm.dma_load(source, base, STRIDE_AREA * 16))
    windows = [(stride, transposed) for stride in strides for transposed in (False, True)]
    assert STRIDE_OUT + 256 * len(windows) <= fm.UMEM_WORDS
    start(s)
    s.mark(name + " operands")
    s.run(loads)
    for window, (stride, transposed) in enumerate(windows):
        label = "stride%02d_%s" % (stride, "transposed" if transposed else "plain")
        s.mark(label)
        measure(s, label, stride_contract(window, stride, transposed, steps))
    out_words = 256 * len(windows)
    out_dram = lay.take_dram(out_words * 16 + 64) + 32
    s.run([fm.dma_store(out_dram, STRIDE_OUT, out_words * 16)])
    return finish(s)


@case
def perf_stride(seed):
    """Bank conflicts at twelve row strides from 1 to 64, plain and transposed."""
    return stride_case("perf_stride", seed, SUBSET_STRIDES, 2048)


@case
def perf_stride_full(seed):
    """Bank conflicts at every row stride from 1 to 64, plain and transposed. Slow."""
    return stride_case("perf_stride_full", seed, range(1, 65), 2048)


# Streaming through ping-pong halves


STREAM_TOKENS = 64
STREAM_K = 256
STREAM_N = 128
STREAM_TILES = 18
STREAM_HALVES = (dict(weights=0x1000, out=0x3000, row=0), dict(weights=0x9000, out=0xB000, row=128))


@case
def perf_stream(seed):
    """Y = X W with X resident and W, larger than the unified memory, streamed in tiles.

    Tile i of W (256 x 128, 64 KiB) is loaded into half i mod 2 while the engines work on
    the other half, and the result tile is stored from the same half. The ring order lets
    the load of tile i + 2 issue as soon as tile i retires: L0 L1 C0 C1, then S(i-2) L(i)
    C(i) for every further tile.
    """
    s = Session("perf_stream", seed)
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0000)
    rng = s.rng
    x, load_x = lay.matrix(fp.random_bf16(rng, (STREAM_TOKENS, STREAM_K)),
                           alloc_rows=STREAM_TOKENS + 16)
    tile_bytes = STREAM_K * STREAM_N * 2
    out_bytes = STREAM_TOKENS * STREAM_N * 2
    weights_dram = lay.take_dram(tile_bytes * STREAM_TILES)
    out_dram = lay.take_dram(out_bytes * STREAM_TILES + 64) + 32
    loads, contracts, stores = [], [], []
    for tile in range(STREAM_TILES):
        half = STREAM_HALVES[tile % 2]
        values = fp.random_bf16(rng, (STREAM_K, STREAM_N), 1 / 16)
        s.place_bf16(weights_dram + tile * tile_bytes, values.reshape(-1))
        w = fp.Matrix(values, half["weights"], STREAM_N // 8, STREAM_K)
        c = fp.Matrix(np.zeros((STREAM_TOKENS, STREAM_N), np.uint16), half["out"], STREAM_N // 8,
                      STREAM_TOKENS)
        c.per_word = 8
        loads.append(fm.dma_load(weights_dram + tile * tile_bytes, w.base, tile_bytes))
        contracts.append(fp.plan_os(x, "mk", w, "kn", c, row0=half["row"]).commands)
        stores.append(fm.dma_store(out_dram + tile * out_bytes, c.base, out_bytes))
    work = loads[0:2] + contracts[0] + contracts[1]
    for tile in range(2, STREAM_TILES):
        work += [stores[tile - 2], loads[tile]] + contracts[tile]
    work += stores[-2:]
    start(s)
    s.mark("perf_stream resident operand")
    s.run(load_x)
    s.mark("perf_stream %d tiles" % STREAM_TILES)
    measure(s, "stream", work)
    s.figure("stream_bytes", tile_bytes * STREAM_TILES)
    return finish(s)


# Reference layer


@case
def perf_ttlayer(seed):
    """Reference layer at the largest ranks, with forward and backward measured apart."""
    s = resident_session("perf_ttlayer", seed, ring_size=4096)
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0000)
    loads, (forward, backward), stores, check = fp.tt_layer(s, lay, (32, 32, 32, 1), passes=True)
    start(s)
    s.mark("perf_ttlayer operands")
    s.run(loads)
    s.mark("perf_ttlayer forward")
    measure(s, "forward", forward)
    s.mark("perf_ttlayer backward")
    measure(s, "backward", backward)
    s.figure("forward_layer_macs", s.layer_macs[0])
    s.figure("backward_layer_macs", s.layer_macs[1])

    # Every step again in a window of its own, after an empty window that gives the fixed
    # part (clear, first fetch, barrier and interrupt). The steps find their operands where
    # the passes left them, so they write the same results again.
    s.mark("perf_ttlayer empty window")
    measure(s, "empty", [])
    for step in s.tt_steps:
        if not step.tiled:
            raise fm.CaseError("%s is not tiled: %s" % (step.name, step.reason))
        s.mark("perf_ttlayer step %s" % step.name)
        measure(s, step.name, step.commands)
        s.figure(step.name + "_layer_macs", step.macs)
        for name in ("er", "ec", "ek"):
            s.figure("%s_grid_%s" % (step.name, name), step.plan[name])
        s.figure(step.name + "_commands", len(step.summary))
        s.figure(step.name + "_computed_cycles", step.plan["cycles"])
    s.run(stores)
    s.tt_errors = check(s.model)
    s.errors = list(s.tt_errors.values())
    return finish(s)


# Back-to-back work on resident operands


B2B_SHAPE = (128, 32, 96)
B2B_COMMANDS = 4
B2B_STATIONARY = 128


def b2b_os_step(s, lay, acc_rows, a, b, index):
    """One tiled OS contraction of the planning model's plan, into its own output."""
    M, K, N = B2B_SHAPE
    plan = ft.plan_mode((M, K, N, True, False), "OS", ft.WB_ENTRIES)
    c, load = lay.output(M, N, False, pitch=fp.ceil_div(N, 8))
    step = fp.TiledStep("os%d" % index, plan, a, "mk", b, "kn", c, acc_rows)

    def check(model):
        data, unknown = model.umem.words(np.arange(c.base, c.base + M * c.pitch))
        if unknown.any():
            raise fm.CaseError("output %d not fully written" % index)
        got = fp.bn(data.reshape(-1).view(np.uint16)).reshape(M, N)
        want = a.as_float() @ b.as_float()
        error = np.linalg.norm(got - want) / np.linalg.norm(want)
        # The drain rounds to BF16 once
        if not error <= 2.0 ** -8:
            raise fm.CaseError("output %d off by %.3g" % (index, error))
        return error

    return step.commands, load, [lay.store(c)], check


def rows_innermost(commands):
    """The same commands with level 0 of every compute CONTRACT moved to the outermost level.

    The slot level of a stationary plan sums the updates of its slots into one row, and the
    issue stage spaces updates of one row by the adder latency. With the row level
    innermost, consecutive steps update different rows and every step can issue at once.
    """
    out, loops = [], []
    for words in commands:
        words = list(words)
        opcode = words[0] & 0xF
        if opcode == fm.OP_LOOP:
            loops.append(words)
            continue
        if opcode == fm.OP_CONTRACT and not fm.field(words[0], 16, 16) and len(loops) > 1:
            loops = loops[1:] + loops[:1]
            for level, loop in enumerate(loops):
                loop[0] = (loop[0] & ~(0x7 << 12)) | (level << 12)
        out += loops + [words]
        loops = []
    return out + loops


def slot_base(commands, base):
    """The same commands with every CONTRACT's slot base set to base."""
    out = []
    for words in commands:
        words = list(words)
        if words[0] & 0xF == fm.OP_CONTRACT:
            words[7] = (words[7] & ~(0x3 << 8)) | (base << 8)
        out.append(words)
    return out


def b2b_case(name, seed, mode):
    """One contraction in a window, and three more of the same shape back to back in a
    second window.

    The second window less the first is the time of two more contractions, each starting
    while the one before still computes. With the engines busy in every cycle once the
    pipeline has filled, those cycles equal the compute steps they add.
    """
    s = resident_session(name, seed)
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0000)
    loads, stores, works, checks = [], [], [], []
    if mode == OS:
        M, K, N = B2B_SHAPE
        a, load_a = lay.matrix(fp.random_bf16(s.rng, (M, K)), alloc_rows=M)
        b, load_b = lay.matrix(fp.random_bf16(s.rng, (K, N)), alloc_rows=K)
        loads += load_a + load_b
        acc_rows = fp.AccRows()
        for index in range(B2B_COMMANDS):
            work, load, store, check = b2b_os_step(s, lay, acc_rows, a, b, index)
            works.append(work)
            loads += load
            stores += store
            checks.append(check)
    else:
        # One pass of K = 8 over 128 lanes: a preload of two slots and a compute command
        # of 128 rows. Pairs take slots 0 and 1 and slots 2 and 3 in turn, so that a preload
        # can run beside the compute before it, and each pair has accumulation rows of its
        # own.
        layouts = ("mk", "kn") if mode == WS else ("km", "kn")
        for index in range(B2B_COMMANDS):
            spec = (mode,) + layouts + (B2B_STATIONARY, B2B_STATIONARY, 8, 0, False)
            plan, load, store = build_contraction(s, lay, spec, B2B_STATIONARY * index)
            works.append(slot_base(rows_innermost(plan.commands), 2 * (index % 2)))
            loads += load
            stores += store
            checks.append(plan.check)
    start(s)
    s.mark(name + " operands")
    s.run(loads)
    s.mark(name + " one command")
    measure(s, "one", works[0])
    s.mark(name + " three commands")
    measure(s, "three", sum(works[1:], []))
    s.run(stores)
    if s.model.reg["ERR_CODE"]:
        raise fm.CaseError("command %d is illegal" % s.model.reg["ERR_INDEX"])
    s.errors = [check(s.model) for check in checks]
    return finish(s)


@case
def perf_b2b_os(seed):
    """Tiled OS contractions back to back, tiles of four slots of 32 k-steps."""
    return b2b_case("perf_b2b_os", seed, OS)


@case
def perf_b2b_ws(seed):
    """WS preload and compute pairs back to back."""
    return b2b_case("perf_b2b_ws", seed, WS)


@case
def perf_b2b_is(seed):
    """IS preload and compute pairs back to back."""
    return b2b_case("perf_b2b_is", seed, IS)


# Abort

# Bursts outstanding at the abort write
ABORT_READS = 8
ABORT_WRITES = 2


@case
def perf_abort(seed):
    """Abort with a long load, a contraction and stores in flight, timed by CYCLES.

    The abort waits for read and write bursts outstanding at the AXI port, and the
    testbench checks that they still are at the abort write. The testbench prints the
    cycles from the abort write to a quiet AXI port. The script reads CYCLES just
    before the abort write and again once ABORT_DONE reads as set, so that difference
    is an upper bound that includes the APB accesses and the polling.
    """
    s, lay = traffic_to_abort("perf_abort", seed)
    s.abort_when(reads=ABORT_READS, writes=ABORT_WRITES, timeout=3000, stamp="CYCLES",
                 label="abort_request_cycles")
    s.poll("STATUS", fm.STATUS_ABORT_DONE, fm.STATUS_ABORT_DONE, 2500)
    s.print_counter("CYCLES", "abort_done_cycles")
    s.read("IRQ_STATUS", fm.IRQ_ABORT_DONE, fm.IRQ_ABORT_DONE)
    s.write("CTRL", 0)
    s.read("STATUS", fm.STATUS_IDLE, 0xF)
    s.write("IRQ_STATUS", fm.IRQ_ABORT_DONE)
    s.model.reg["IRQ_STATUS"] = 0

    s.mark("run after abort")
    s.ring_setup(tail=s.head)
    s.enable()
    load, store, _ = copy_job(s, lay, 500, rows=2)
    s.run([load, store])
    return finish(s)


# Vector unit throughput


def vector_window(s, label, words):
    """CYCLES from a counter clear to a barrier behind one command.

    The command and the barrier share one fetch burst, because the pair starts at an
    even slot. The same window around a NOP gives the fixed part (clear, fetch, barrier
    and interrupt), and the difference of the two is the command's time from decode to
    retirement.
    """
    if s.head % 2:
        s.run([])
    s.push([words, fm.barrier(irq=True)])
    s.write("CTRL", CTRL_ENABLE | CTRL_COUNTER_CLEAR)
    budget = s.kick()
    s.wait_irq(budget)
    s.print_counter("CYCLES", label + "_cycles")
    s.read("IRQ_STATUS", fm.IRQ_BARRIER, fm.IRQ_BARRIER)
    s.write("IRQ_STATUS", fm.IRQ_BARRIER)
    s.model.reg["IRQ_STATUS"] &= ~fm.IRQ_BARRIER
    s.read("BARRIER_INDEX")
    s.read("ERR_CODE")


def vector_perf_case(name, seed, build):
    s = resident_session(name, seed)
    lay = fp.Layout(s, 0x0100_0000)
    arena = vc.Arena(s, 0x1000, 0xE000)
    setup, words = build(s, arena)
    start(s)
    s.mark(name + " operands")
    s.run([arena.load(lay)] + setup)
    s.mark(name + " baseline")
    vector_window(s, "baseline", fm.nop())
    s.mark(name + " vector")
    vector_window(s, "vector", words)
    s.figure("vector_accesses", s.model.vector_log[-1]["accesses"])
    s.run([arena.store(lay)])
    return vc.finish_nan(s)


@case
def perf_vector_adamw(seed):
    """One in-place AdamW step on FP32 tensors of 48 x 512, 5,376 port accesses."""
    rows, cols = 48, 512

    def build(s, arena):
        rng = s.rng
        w = arena.tensor(rows, cols, vc.FP32, values=vc.random_values(rng, vc.FP32, (rows, cols),
                                                                       1.0, 0.0))
        g = arena.tensor(rows, cols, vc.FP32, values=vc.random_values(rng, vc.FP32, (rows, cols),
                                                                       0.1, 0.0))
        m = arena.tensor(rows, cols, vc.FP32, values=vc.random_values(rng, vc.FP32, (rows, cols),
                                                                       0.01, 0.0))
        v = arena.tensor(rows, cols, vc.FP32,
                         values=vc.positive(vc.random_values(rng, vc.FP32, (rows, cols), 0.01,
                                                             0.0), vc.FP32))
        scalars = fm.param(fv.adamw_scalars(1e-3, 0.01, 0.9, 0.999, 1e-8, 10) + [0] * 8)
        return [scalars], vc.vec(fv.ADAMW, rows, cols, x=w, y=g, u=m, v=v, z=w, z2=m, z3=v)

    return vector_perf_case("perf_vector_adamw", seed, build)


@case
def perf_vector_quant(seed):
    """QUANT of a BF16 tensor of 64 x 1024, 4,608 port accesses."""
    rows, cols = 64, 1024

    def build(s, arena):
        x = arena.tensor(rows, cols, vc.BF16, values=vc.random_values(s.rng, vc.BF16, (rows, cols),
                                                                       2.0, 0.001))
        codes = arena.tensor(rows, cols, vc.INT8)
        scales = arena.tensor(rows, cols, vc.FP32, elements=cols // 32)
        return [], vc.vec(fv.QUANT, rows, cols, x=x, z=codes, z2=scales)

    return vector_perf_case("perf_vector_quant", seed, build)


# Bank conflicts of planned contractions
#
# The contractions that host software gives, with A and B both stored at one row pitch.
# Per stride there are two shapes, each plain (A M-last, B N-last) and transposed (both
# K-last): the step of the reference layer whose plan fetches the most blocks per compute
# step, and the dense shape with the highest such rate. A window holds the contraction
# repeated until it has PLAN_STEPS compute steps, each copy into its own output, so that
# the first fetch and the barrier weigh less in the figure.

PLAN_STEPS = 1024
PLAN_LAYOUTS = (("plain", ("km", "kn")), ("transposed", ("mk", "nk")))


def plan_shapes():
    """(name, M, K, N, layout name, layouts) of every window of one stride."""
    step = fp.busiest_layer_step()
    shapes = []
    for layout, layouts in PLAN_LAYOUTS:
        shapes.append(("layer", step["M"], step["K"], step["N"], layout, layouts))
    for layout, layouts in PLAN_LAYOUTS:
        M, K, N = fp.busiest_dense_shape(layout == "transposed")
        shapes.append(("dense", M, K, N, layout, layouts))
    return shapes


def strided_operand(s, lay, rows, cols, pitch):
    """A random operand at the given row pitch and the commands that load it.

    The operand is loaded as one run of elements, gaps between rows included, unless that
    takes longer than a burst a row: about 16 cycles a burst with 16 reads in flight at
    250 cycles of latency, against 32 bytes a cycle for a run.
    """
    flat = fp.random_bf16(s.rng, fp.StridedMatrix.span(rows, cols, pitch))
    m = fp.StridedMatrix(flat, rows, cols, pitch)
    m.base = lay.take_umem(m.words)
    if m.overlapping or len(flat) * 2 // 32 <= 16 * rows:
        source = lay.take_dram(len(flat) * 2)
        s.place_bf16(source, flat)
        return m, [fm.dma_load(source, m.base, len(flat) * 2)]
    source = lay.take_dram(m.values.size * 2)
    s.place_bf16(source, m.values.reshape(-1))
    return m, [fm.dma_load(source, m.base, cols * 2, counts=(rows, 1, 1),
                           umem_strides=(pitch, 0, 0), dram_strides=(cols * 2, 0, 0))]


def output_area(s, lay, count, rows, cols):
    """count BF16 outputs side by side, with one background load and one store for all."""
    first = lay.umem
    outputs = []
    for _ in range(count):
        c = fp.Matrix(np.zeros((rows, cols), np.uint16), 0, fp.ceil_div(cols, 8))
        c.per_word = 8
        c.base = lay.take_umem(c.words)
        outputs.append(c)
    words = lay.umem - first
    back = lay.take_dram(words * 16)
    s.place_bf16(back, lay.background(words * 8))
    load = fm.dma_load(back, first, words * 16)
    store = fm.dma_store(lay.take_dram(words * 16 + 64) + 32, first, words * 16)
    return outputs, load, store


def output_check(a, a_layout, b, b_layout, outputs):
    """Every copy's drained result against float64, within the one BF16 rounding."""
    am, bm = fp.matmul_inputs(a, a_layout, b, b_layout)
    want = am @ bm

    def check(model):
        worst = 0.0
        for index, c in enumerate(outputs):
            data, unknown = model.umem.words(np.arange(c.base, c.base + c.rows * c.pitch))
            if unknown.any():
                raise fm.CaseError("output %d not fully written" % index)
            got = fp.bn(data.reshape(-1).view(np.uint16)).reshape(c.rows, c.cols)
            error = np.linalg.norm(got - want) / np.linalg.norm(want)
            if not error <= 2.0 ** -8:
                raise fm.CaseError("output %d off by %.3g" % (index, error))
            worst = max(worst, error)
        return worst

    return check


def planned_window(s, lay, label, pitch, shape, steps_wanted=PLAN_STEPS):
    """Loads, the measured work and the store of one planned contraction at one pitch."""
    name, M, K, N, layout, (a_layout, b_layout) = shape
    k_last = layout == "transposed"
    plan = ft.plan_mode((M, K, N, k_last, k_last), "OS", ft.WB_ENTRIES)
    copies = fp.ceil_div(steps_wanted, plan["steps"])
    lay.umem = 0
    a_rows, a_cols = (M, K) if a_layout == "mk" else (K, M)
    b_rows, b_cols = (K, N) if b_layout == "kn" else (N, K)
    a, load_a = strided_operand(s, lay, a_rows, a_cols, pitch)
    b, load_b = strided_operand(s, lay, b_rows, b_cols, pitch)
    outputs, load_c, store = output_area(s, lay, copies, M, N)
    if lay.umem > fm.UMEM_WORDS:
        raise fm.CaseError("%s does not fit the unified memory" % label)
    acc_rows = fp.AccRows()
    work = []
    for index, c in enumerate(outputs):
        step = fp.TiledStep("%s copy %d" % (label, index), plan, a, a_layout, b, b_layout, c,
                            acc_rows)
        work += step.commands
    order, routes = plan["route"]
    fields = dict(pitch=pitch, M=M, K=K, N=N, er=plan["er"], ec=plan["ec"], ek=plan["ek"],
                  a_block_rows=routes["A"][0], b_block_rows=routes["B"][0], copies=copies,
                  copy_steps=plan["steps"], copy_commands=len(work) // copies,
                  a_blocks=plan["blocks"][0], b_blocks=plan["blocks"][1],
                  a_base=a.base, b_base=b.base)
    for key, value in fields.items():
        s.figure("%s_%s" % (label, key), value)
    s.figure("%s_slots" % label, plan["slots"])
    return load_a + load_b + [load_c], work, [store], output_check(a, a_layout, b, b_layout,
                                                                   outputs)


def stride_plan_case(name, seed, strides):
    windows = [(stride, shape) for stride in strides for shape in plan_shapes()]
    s = resident_session(name, seed, ring_size=1 << 16)
    lay = fp.Layout(s, 0x0100_0000, umem_base=0)
    s.errors = []
    start(s)
    for stride, shape in windows:
        label = "s%02d_%s_%s" % (stride, shape[0], shape[4])
        loads, work, store, check = planned_window(s, lay, label, stride, shape)
        s.mark(label + " operands")
        s.run(loads)
        s.mark(label)
        measure(s, label, work)
        s.run(store)
        # The next window loads over these outputs, so they are checked now
        if s.model.reg["ERR_CODE"]:
            raise fm.CaseError("command %d is illegal" % s.model.reg["ERR_INDEX"])
        s.errors.append(check(s.model))
    return finish(s)


@case
def perf_stride_plan(seed):
    """Planned contractions with both operands at twelve row strides, plain and transposed."""
    return stride_plan_case("perf_stride_plan", seed, SUBSET_STRIDES)


@case
def perf_stride_plan_full1(seed):
    """Planned contractions at row strides 1 to 16. Slow, with the other three parts the
    full sweep of perf-sweep."""
    return stride_plan_case("perf_stride_plan_full1", seed, range(1, 17))


@case
def perf_stride_plan_full2(seed):
    """Planned contractions at row strides 17 to 32."""
    return stride_plan_case("perf_stride_plan_full2", seed, range(17, 33))


@case
def perf_stride_plan_full3(seed):
    """Planned contractions at row strides 33 to 48."""
    return stride_plan_case("perf_stride_plan_full3", seed, range(33, 49))


@case
def perf_stride_plan_full4(seed):
    """Planned contractions at row strides 49 to 64."""
    return stride_plan_case("perf_stride_plan_full4", seed, range(49, 65))


# Transposed against plain, contraction by contraction
#
# Each contraction runs in four windows. The first is the usual one. The second holds as
# many NOPs as the first has commands, so that its barrier arrives in the same cycle, and
# the first less the second is the CONTRACT's time from decode to retirement (less the
# NOP's own, which is the same for both layouts). The last two poll MAC_BUSY_LO for the
# second and the last compute step and read CYCLES after each. A poll reads every two
# cycles, so the fourth window starts its polls one cycle later than the third, and the
# earlier of the two readings of each step is exact. MAC_BUSY holds 2 or 3 for at least
# two cycles, so neither poll can step over it. The first step cannot be polled that way.

TRANSPOSE_M, TRANSPOSE_K, TRANSPOSE_N = 64, 128, 128


def nop_window(s, label, count):
    s.push([fm.nop()] * count + [fm.barrier(irq=True)])
    s.write("CTRL", CTRL_ENABLE | CTRL_COUNTER_CLEAR)
    budget = s.kick()
    s.wait_irq(budget)
    s.print_counter("CYCLES", label + "_cycles")
    s.read("IRQ_STATUS", fm.IRQ_BARRIER, fm.IRQ_BARRIER)
    s.write("IRQ_STATUS", fm.IRQ_BARRIER)
    s.model.reg["IRQ_STATUS"] &= ~fm.IRQ_BARRIER


def polled_window(s, label, commands, delay):
    first = len(s.model.contract_log)
    s.push(list(commands) + [fm.barrier(irq=True)])
    s.write("CTRL", CTRL_ENABLE | CTRL_COUNTER_CLEAR)
    budget = s.kick()
    if delay:
        s.idle(delay)
    steps = sum(entry["compute_steps"] for entry in s.model.contract_log[first:])
    assert steps >= 3
    s.poll("MAC_BUSY_LO", 0xFFFFFFFE, 2, budget)
    s.print_counter("CYCLES", label + "_second_step")
    s.poll("MAC_BUSY_LO", 0xFFFFFFFF, steps, budget)
    s.print_counter("CYCLES", label + "_last_step")
    s.wait_irq(budget)
    s.read("IRQ_STATUS", fm.IRQ_BARRIER, fm.IRQ_BARRIER)
    s.write("IRQ_STATUS", fm.IRQ_BARRIER)
    s.model.reg["IRQ_STATUS"] &= ~fm.IRQ_BARRIER
    s.read("ERR_CODE")


def timed_contraction(s, label, commands):
    s.mark(label)
    measure(s, label, commands)
    s.mark(label + " NOPs")
    nop_window(s, label + "_nops", len(commands))
    for phase in (0, 1):
        s.mark("%s polled, phase %d" % (label, phase))
        polled_window(s, "%s_polled%d" % (label, phase), commands, phase)


def transpose_stride_run(s, lay, stride, layout):
    """The planned 64 x 128 x 128 contraction, A M-last or K-last, A and B at one pitch."""
    a_layout = "mk" if layout == "transposed" else "km"
    a_rows, a_cols = ((TRANSPOSE_M, TRANSPOSE_K) if a_layout == "mk"
                      else (TRANSPOSE_K, TRANSPOSE_M))
    plan = ft.plan_mode((TRANSPOSE_M, TRANSPOSE_K, TRANSPOSE_N, a_layout == "mk", False), "OS",
                        ft.WB_ENTRIES)
    lay.umem = 0
    a, load_a = strided_operand(s, lay, a_rows, a_cols, stride)
    # B goes to the same word in both layouts, after the larger A, so that only A differs
    lay.umem = a.base
    lay.take_umem(max(fp.StridedMatrix.size(rows, cols, stride) for rows, cols in (
        (TRANSPOSE_M, TRANSPOSE_K), (TRANSPOSE_K, TRANSPOSE_M))))
    b, load_b = strided_operand(s, lay, TRANSPOSE_K, TRANSPOSE_N, stride)
    outputs, load_c, store = output_area(s, lay, 1, TRANSPOSE_M, TRANSPOSE_N)
    step = fp.TiledStep("s%02d %s" % (stride, layout), plan, a, a_layout, b, "kn", outputs[0],
                        fp.AccRows())
    label = "s%02d_%s" % (stride, layout)
    s.figure(label + "_grid", plan["er"] * 10000 + plan["ec"] * 100 + plan["ek"])
    s.figure(label + "_a_base", a.base)
    s.figure(label + "_b_base", b.base)
    s.figure(label + "_a_block_rows", plan["route"][1]["A"][0])
    return load_a + load_b + [load_c], step.commands, [store], output_check(
        a, a_layout, b, "kn", outputs)


@case
def perf_transpose_contract(seed):
    """Transposed against plain from decode to retirement and from the first compute step
    to the last: the 64 x 128 x 128 contraction of perf_transpose, and the planned one with
    A and B at each stride of perf_stride."""
    s = resident_session("perf_transpose_contract", seed, ring_size=1 << 14)
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0000)
    s.errors = []
    start(s)
    for layout, a_layout in (("plain", "km"), ("transposed", "mk")):
        lay.umem = 0
        plan, loads, stores = build_contraction(
            s, lay, (OS, a_layout, "kn", TRANSPOSE_M, TRANSPOSE_N, TRANSPOSE_K, 0, False), 0)
        s.mark("dense %s operands" % layout)
        s.run(loads)
        timed_contraction(s, "dense_" + layout, plan.commands)
        s.run(stores)
        s.errors.append(plan.check(s.model))
    for stride in SUBSET_STRIDES:
        for layout in ("plain", "transposed"):
            loads, commands, stores, check = transpose_stride_run(s, lay, stride, layout)
            s.mark("s%02d %s operands" % (stride, layout))
            s.run(loads)
            timed_contraction(s, "s%02d_%s" % (stride, layout), commands)
            s.run(stores)
            s.errors.append(check(s.model))
    if s.model.reg["ERR_CODE"]:
        raise fm.CaseError("command %d is illegal" % s.model.reg["ERR_INDEX"])
    return finish(s)
