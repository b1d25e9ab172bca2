"""Top-level scenarios. Each builds a session whose model run gives the expected images."""

import numpy as np

import fnp_model as fm
import fnp_numerics as fn
import fnp_plan as fp
from fnp_case import Session

CASES = {}

CTRL_ENABLE = 1 << 0
CTRL_ABORT = 1 << 1


def case(function):
    CASES[function.__name__] = function
    return function


def prefill(session, address, length, margin=64):
    """Random old contents around a store target, so stray and missing writes show."""
    start = address - margin
    session.place(start, session.random_bytes(length + 2 * margin))


def start(session, irq_enable=fm.IRQ_BARRIER, tail=0):
    session.write("IRQ_ENABLE", irq_enable)
    session.model.reg["IRQ_ENABLE"] = irq_enable
    session.ring_setup(tail)
    session.enable()


def finish(session, status=fm.STATUS_IDLE, mask=0x1F):
    session.poll("STATUS", mask, status, 5000)
    session.end()
    return session


def recover_from_abort(s, done_within, nan=False, nan_irq=None):
    """Wait for ABORT_DONE after an abort, check the registers that the specification
    defines then, clear CTRL and the interrupt, and enable the ring again at its head.

    nan tells whether NAN_SEEN and the NaN interrupt are set beside ABORT_DONE. None
    leaves them and NAN_INDEX unchecked, for a cut command that may have stored a NaN
    that the model does not know of, and clears the interrupt either way. nan_irq, where
    given, tells the NaN interrupt apart, for a case that cleared it before the abort."""
    nan_status = fm.STATUS_NAN_SEEN if nan else 0
    nan_irq = fm.IRQ_NAN if (nan if nan_irq is None else nan_irq) else 0
    status_mask = 0xF if nan is None else 0x1F
    irq_mask = 0xF & ~fm.IRQ_NAN if nan is None else 0xF
    clear = fm.IRQ_ABORT_DONE | (fm.IRQ_NAN if nan is not False else 0)

    s.poll("STATUS", fm.STATUS_ABORT_DONE, fm.STATUS_ABORT_DONE, done_within)
    s.read("STATUS", fm.STATUS_ABORT_DONE | nan_status,
           (fm.STATUS_ABORT_DONE | fm.STATUS_ABORTING | fm.STATUS_NAN_SEEN) & status_mask)
    s.read("IRQ_STATUS", fm.IRQ_ABORT_DONE | nan_irq, irq_mask)
    s.read("CTRL", CTRL_ENABLE | CTRL_ABORT, 0x7)
    s.read("RING_TAIL", s.head)
    s.read("RING_HEAD", s.head)
    s.read("ERR_CODE", 0)
    names = ["BARRIER_COUNT", "RING_BASE_LO", "RING_BASE_HI", "RING_SIZE", "IRQ_ENABLE", "PREC",
             "BARRIER_INDEX", "ERR_INDEX", "ERR_NEXT"]
    if nan is not None:
        names.append("NAN_INDEX")
    for name in names:
        s.read(name)

    s.write("CTRL", 0)
    s.model.reg["CTRL"] = 0
    s.read("CTRL", 0, 0x7)
    s.read("STATUS", fm.STATUS_IDLE | nan_status, status_mask)
    s.write("IRQ_STATUS", clear)
    s.model.reg["IRQ_STATUS"] = 0
    s.read("IRQ_STATUS", 0)
    s.ring_setup(tail=s.head)
    s.enable()


# DMA


@case
def dma_roundtrip(seed):
    """Strided, unaligned 4-D transfers, zero-filled tails, wrap and later-row-wins."""
    s = Session("dma_roundtrip", seed)
    src, src_len = 0x0020_0003, 5000 + 2 * 1000 + 45
    s.place(src, s.random_bytes(src_len + 64))
    far = 0x01_2345_6F00
    s.place(far, s.random_bytes(512))
    big = 0x0040_0F10
    s.place(big, s.random_bytes(5000))
    s.place(0x0060_0000, s.random_bytes(256))

    shape = dict(counts=(5, 3, 2), umem_strides=(4, 24, 80), dram_strides=(77, 1000, 5000))
    stores = [
        # Whole words, so the zero tails of the 45-byte rows land in DRAM
        (0x0030_0005, 48, dict(counts=(5, 3, 2), umem_strides=(4, 24, 80),
                               dram_strides=(64, 320, 1000))),
        # Exact rows packed back to back, odd addresses
        (0x0031_0011, 45, dict(counts=(15, 2, 1), umem_strides=(4, 80, 0),
                               dram_strides=(45, 15 * 45, 0))),
    ]
    commands = [fm.dma_load(src, 0x0100, 45, **shape)]
    for address, row, kw in stores:
        commands.append(fm.dma_store(address, 0x0100, row, **kw))

    # 4 KiB crossings and long bursts, at a word that a four-engine build takes as 0x0400
    commands.append(fm.dma_load(big, 0x2400, 5000))
    commands.append(fm.dma_store(0x0050_0FF8, 0x2400, 5000))
    stores.append((0x0050_0FF8, 5000, {}))

    # Address above 4 GiB, and a unified-memory address that wraps past 0xFFFF
    commands.append(fm.dma_load(far + 7, 0xFFFE, 64))
    commands.append(fm.dma_store(far + 0x100 + 3, 0xFFFE, 64))
    stores.append((far + 0x100 + 3, 64, {}))

    # Later rows win in the unified memory and in DRAM
    commands.append(fm.dma_load(0x0060_0000, 0x3000, 32, counts=(3, 1, 1), dram_strides=(40, 0, 0)))
    commands.append(fm.dma_store(0x0061_0000, 0x3000, 32))
    stores.append((0x0061_0000, 32, {}))
    commands.append(fm.dma_load(0x0060_0080, 0x3010, 96))
    commands.append(fm.dma_store(0x0062_0004, 0x3010, 20, counts=(3, 1, 1), umem_strides=(2, 0, 0)))
    stores.append((0x0062_0004, 20, {}))

    for address, row, kw in stores:
        extent = row
        if kw:
            c, d = kw["counts"], kw["dram_strides"]
            extent = row + (c[0] - 1) * d[0] + (c[1] - 1) * d[1] + (c[2] - 1) * d[2]
        prefill(s, address, extent)

    start(s)
    s.mark("dma round trips")
    s.run(commands)
    return finish(s)


# Contractions


def stored(rng, layout, rows, cols):
    """Values of an operand in its stored orientation."""
    return fp.random_bf16(rng, (rows, cols))


def padded(rows):
    return 16 * fp.ceil_div(rows, 16) + 16


def build_contraction(s, lay, spec, row0):
    """Matrices, plan and store of one contraction spec."""
    mode, a_layout, b_layout, M, N, K, reduce, fp32 = spec
    rng = s.rng
    a_shape = (M, K) if a_layout == "mk" else (K, M)
    b_shape = (K, N) if b_layout == "kn" else (N, K)
    a, load_a = lay.matrix(stored(rng, a_layout, *a_shape), alloc_rows=padded(a_shape[0]))
    b, load_b = lay.matrix(stored(rng, b_layout, *b_shape), alloc_rows=padded(b_shape[0]))
    out_rows, out_cols = (N, M) if mode == fm.MODE_IS else (M, N)
    c, load_c = lay.output(padded(out_rows) - 16, out_cols, fp32)
    if mode == fm.MODE_OS:
        plan = fp.plan_os(a, a_layout, b, b_layout, c, row0=row0, reduce=reduce, fp32=fp32)
    else:
        plan = fp.plan_stationary(mode, a, a_layout, b, b_layout, c, row0=row0, reduce=reduce,
                                  fp32=fp32)
    return plan, load_a + load_b + load_c, [lay.store(c)]


def contraction_case(name, seed, specs, garbage="finite"):
    s = Session(name, seed)
    lay = fp.Layout(s, 0x0100_0000, garbage=garbage)
    loads, work, stores, plans = [], [], [], []
    row0 = 0
    for spec in specs:
        plan, load, store = build_contraction(s, lay, spec, row0)
        row0 += 64
        loads += load
        work += plan.commands
        stores += store
        plans.append(plan)
    start(s)
    s.mark(name)
    s.run(loads + work + stores)
    s.errors = [plan.check(s.model) for plan in plans]
    return finish(s)


OS, WS, IS = fm.MODE_OS, fm.MODE_WS, fm.MODE_IS


@case
def contract_os(seed):
    """OS with M-last and K-last operands, sizes off multiples of 4, outputs of 6, 12, 24."""
    return contraction_case("contract_os", seed, [
        (OS, "km", "kn", 6, 12, 20, 0, False),
        (OS, "mk", "nk", 13, 6, 11, 0, False),
        (OS, "mk", "kn", 18, 24, 32, 0, True),
        (OS, "km", "nk", 3, 24, 7, 0, True),
    ])


@case
def contract_ws(seed):
    """WS with both streamed layouts, K across passes and a 32-engine reduction."""
    return contraction_case("contract_ws", seed, [
        (WS, "mk", "kn", 5, 12, 22, 0, False),
        (WS, "km", "nk", 11, 6, 13, 0, False),
        (WS, "km", "kn", 9, 24, 40, 0, True),
        (WS, "mk", "nk", 7, 10, 150, 5, True),
    ])


@case
def contract_is(seed):
    """IS with both streamed layouts, K across passes and a 32-engine reduction."""
    return contraction_case("contract_is", seed, [
        (IS, "km", "nk", 12, 5, 22, 0, False),
        (IS, "mk", "kn", 6, 11, 13, 0, False),
        (IS, "km", "kn", 24, 9, 40, 0, True),
        (IS, "mk", "nk", 10, 7, 150, 5, True),
    ])


@case
def contract_reduce(seed):
    """OS with reduction groups of 2 to 32 engines, one fold order each."""
    return contraction_case("contract_reduce", seed, [
        (OS, "mk", "nk", 5, 3, 37, 1, True),
        (OS, "mk", "nk", 8, 4, 20, 2, False),
        (OS, "mk", "nk", 3, 2, 64, 3, True),
        (OS, "mk", "nk", 16, 4, 9, 4, True),
        (OS, "mk", "nk", 6, 1, 70, 5, True),
    ])


@case
def contract_narrow(seed):
    """OS, WS and IS on blocks of one row with at most 16 lanes a side, which a
    four-engine build computes as the full one does."""
    return contraction_case("contract_narrow", seed, [
        (OS, "km", "kn", 12, 10, 40, 0, False),
        (OS, "km", "kn", 16, 16, 33, 0, True),
        (OS, "km", "kn", 3, 5, 7, 0, True),
        (WS, "mk", "kn", 6, 9, 14, 0, True),
        (WS, "mk", "kn", 24, 16, 7, 0, False),
        (IS, "km", "nk", 12, 5, 13, 0, False),
        (IS, "km", "nk", 16, 16, 16, 0, True),
    ])


@case
def padding_nan(seed):
    """Every absent lane reads NaN or infinity from the background and must add nothing."""
    return contraction_case("padding_nan", seed, [
        (OS, "mk", "nk", 7, 5, 13, 0, False),
        (OS, "km", "kn", 10, 6, 3, 0, True),
        (WS, "km", "nk", 5, 3, 9, 0, True),
        (IS, "mk", "kn", 3, 7, 6, 0, False),
        (WS, "mk", "nk", 3, 2, 45, 5, True),
    ], garbage="nan")


def bf(x):
    return int(fn.bf16_from_float([x])[0])


@case
def numerics(seed):
    """Cancellation, subnormal products, overflow and NaN inside one 32-engine reduction."""
    s = Session("numerics", seed)
    lay = fp.Layout(s, 0x0100_0000)
    K, N = 128, 3
    a = np.zeros((6, K), np.uint16)
    b = np.zeros((N, K), np.uint16)
    b[:] = bf(1.0)
    # Row 0: 2^60 and -2^60 in different engines, with 1.0 beside them, so the fold
    # order decides whether the 1.0 survives
    a[0, 0], a[0, 1], a[0, 32 * 1 + 0], a[0, 17] = bf(2.0 ** 60), bf(1.0), bf(-2.0 ** 60), bf(3.0)
    # Row 1: pairs of engines that cancel exactly
    a[1, 0::2] = fn.bf16_from_float(s.rng.standard_normal(64))
    a[1, 1::2] = a[1, 0::2] ^ 0x8000
    # Row 2: subnormal products, some rounded
    a[2, :] = fn.bf16_from_float(2.0 ** -70 * (1 + s.rng.integers(0, 128, K) / 128.0))
    b[1, :] = fn.bf16_from_float(2.0 ** -75 * (1 + s.rng.integers(0, 128, K) / 128.0))
    b[2, :] = bf(-2.0 ** -80)
    # Row 3: 0 * inf in one lane
    a[3, :] = bf(0.5)
    a[3, 40] = 0x7F80
    b[0, 40] = 0x0000
    # Row 4: inf - inf across engines
    a[4, 5], a[4, 70] = 0x7F80, 0xFF80
    # Row 5: overflow to infinity
    a[5, :] = bf(2.0 ** 126)
    am, load_a = lay.matrix(a, alloc_rows=32)
    bm, load_b = lay.matrix(b, alloc_rows=32)
    c, load_c = lay.output(16, 6, True)
    plan = fp.plan_stationary(WS, am, "mk", bm, "nk", c, row0=0, reduce=5, fp32=True)
    start(s)
    s.mark("numerics")
    s.run(load_a + load_b + load_c + plan.commands + [lay.store(c)])
    nan_index = s.model.reg["NAN_INDEX"]
    assert s.model.nan_seen and nan_index
    s.read("NAN_INDEX")
    s.read("IRQ_STATUS", fm.IRQ_NAN, fm.IRQ_NAN)
    return finish(s, fm.STATUS_IDLE | fm.STATUS_NAN_SEEN)


def fixed_output(c_handle, rows, cols):
    """Matrix handle over a drained output, read back from the model later."""
    return fp.Matrix(np.zeros((rows, cols), np.uint16), c_handle.base, c_handle.pitch,
                     c_handle.alloc_rows)


def set_drain_format(words, fmt):
    words = list(words)
    words[0] = (words[0] & ~(7 << 28)) | (fmt << 28)
    return words


@case
def ordering(seed):
    """Operand reload between equal contractions, a transposed read of a result still
    being written back, and a CONFIG change between commands."""
    s = Session("ordering", seed)
    lay = fp.Layout(s, 0x0100_0000)
    rng = s.rng
    M, N, K = 12, 10, 24

    # Contraction, reload of its A operand, the same contraction again
    a_old = fp.random_bf16(rng, (M, K))
    a_new = fp.random_bf16(rng, (M, K))
    a, load_a = lay.matrix(a_old, alloc_rows=32)
    b, load_b = lay.matrix(fp.random_bf16(rng, (K, N)), alloc_rows=48)
    c1, load_c1 = lay.output(16, N, False)
    c2, load_c2 = lay.output(16, N, False)
    p1 = fp.plan_os(a, "mk", b, "kn", c1, row0=0)
    p2 = fp.plan_os(a, "mk", b, "kn", c2, row0=32)
    reload_src = lay.take_dram(a_new.size * 2)
    s.place_bf16(reload_src, a_new.reshape(-1))
    reload = fm.dma_load(reload_src, a.base, K * 2, counts=(M, 1, 1), umem_strides=(a.pitch, 0, 0),
                         dram_strides=(K * 2, 0, 0))
    p2.expected = fn.bf16_bits_to_f32(a_new).astype(np.float64) @ b.as_float()

    # A result read transposed by the next contraction while it drains
    c3, load_c3 = lay.output(16, N, False)
    p3 = fp.plan_os(a, "mk", b, "kn", c3, row0=64)
    t = fixed_output(c3, M, N)
    b2, load_b2 = lay.matrix(fp.random_bf16(rng, (N, 7)), alloc_rows=32)
    c4, load_c4 = lay.output(16, 7, True)
    p4 = fp.plan_os(t, "mk", b2, "kn", c4, row0=128, fp32=True)

    # The drain format from the gradient class, before and after a CONFIG
    c5, load_c5 = lay.output(16, N, False)
    c6, load_c6 = lay.output(16, N, True)
    p5 = fp.plan_os(a, "mk", b, "kn", c5, row0=192)
    p6 = fp.plan_os(a, "mk", b, "kn", c6, row0=256, fp32=True)
    p5.commands[-1] = set_drain_format(p5.commands[-1], fm.FMT_GRAD)
    p6.commands[-1] = set_drain_format(p6.commands[-1], fm.FMT_GRAD)
    p5.expected = p6.expected = p2.expected

    loads = load_a + load_b + load_c1 + load_c2 + load_c3 + load_b2 + load_c4 + load_c5 + load_c6
    work = (p1.commands + [reload] + p2.commands + p3.commands + p4.commands + p5.commands
            + [fm.config(fm.FMT_FP32 << 4)] + p6.commands)
    stores = [lay.store(x) for x in (c1, c2, c3, c4, c5, c6)]
    start(s)
    s.mark("ordering")
    s.run(loads + p1.commands + [reload] + p2.commands)
    p1.expected = fn.bf16_bits_to_f32(a_old).astype(np.float64) @ b.as_float()
    errors = [p1.check(s.model), p2.check(s.model)]
    s.run(p3.commands + p4.commands + p5.commands + [fm.config(fm.FMT_FP32 << 4)] + p6.commands
          + stores)
    values, _ = s.model.umem.words(np.arange(c3.base, c3.base + 16 * c3.pitch))
    t.values = values.reshape(16, -1).view(np.uint16)[:M, :N].copy()
    p3.expected = p2.expected
    p4.expected = t.as_float() @ b2.as_float()
    errors += [p.check(s.model) for p in (p3, p4, p5, p6)]
    s.errors = errors
    s.read("PREC")
    s.write("PREC", 0)
    s.model.reg["PREC"] = 0
    s.read("PREC")
    return finish(s)


# Errors, abort and reset


def copy_job(s, lay, length, rows=1):
    """Load random DRAM data into the unified memory and store it elsewhere."""
    src = lay.take_dram(length * rows + 64) + 5
    s.place(src, s.random_bytes(length * rows))
    word = lay.take_umem(fp.ceil_div(length, 16) * rows + 16)
    dst = lay.take_dram(length * rows + 256) + 64 + 3
    prefill(s, dst, length * rows)
    load = fm.dma_load(src, word, length, counts=(rows, 1, 1),
                       umem_strides=(fp.ceil_div(length, 16), 0, 0), dram_strides=(length, 0, 0))
    store = fm.dma_store(dst, word, length, counts=(rows, 1, 1),
                         umem_strides=(fp.ceil_div(length, 16), 0, 0), dram_strides=(length, 0, 0))
    return load, store, (src, word, dst)


def wait_stop(s, cycles=40000):
    s.wait_irq(cycles)
    s.poll("STATUS", fm.STATUS_STOPPED, fm.STATUS_STOPPED, 5000)
    for name in ("ERR_CODE", "ERR_INDEX", "ERR_NEXT"):
        s.read(name)
    s.read("IRQ_STATUS", fm.IRQ_ERROR, fm.IRQ_ERROR)


@case
def illegal_after_store(seed):
    """An illegal opcode right behind a store that depends on a load."""
    s = Session("illegal_after_store", seed)
    lay = fp.Layout(s, 0x0100_0000)
    load, store, _ = copy_job(s, lay, 200, rows=3)
    late_load, late_store, _ = copy_job(s, lay, 64)
    start(s, fm.IRQ_ERROR)
    s.mark("illegal opcode after a dependent store")
    s.push([load, store, fm.cmd(12), late_load, late_store])
    s.kick()
    assert s.model.reg["ERR_CODE"] == fm.ERR_ILLEGAL_OPCODE
    wait_stop(s)
    s.end()
    return s


def illegal_variants(s, lay):
    """One illegal command per error code, each after a reset."""
    a, load_a = lay.matrix(fp.random_bf16(s.rng, (8, 16)), alloc_rows=32)
    b, load_b = lay.matrix(fp.random_bf16(s.rng, (16, 8)), alloc_rows=32)
    c, load_c = lay.output(16, 8, False)
    good = fp.plan_os(a, "mk", b, "kn", c, row0=0)
    contract = good.commands[-1]
    loops = good.commands[:-1]

    def with_field(words, index, hi, lo, value):
        words = list(words)
        mask = ((1 << (hi - lo + 1)) - 1) << lo
        words[index] = (words[index] & ~mask) | ((value << lo) & mask)
        return words

    src_load, _, _ = copy_job(s, lay, 32)
    return [
        ("opcode 9", fm.cmd(9)),
        ("VECTOR of 0 rows", fm.cmd(fm.OP_VECTOR)),
        ("A format FP32", with_field(contract, 0, 21, 19, fm.FMT_FP32)),
        ("drain format INT8", with_field(contract, 0, 30, 28, fm.FMT_INT8)),
        ("mode 3", with_field(contract, 0, 13, 12, 3)),
        ("preload in OS", with_field(contract, 0, 16, 16, 1)),
        ("depth 7", with_field(contract, 3, 27, 25, 7)),
        ("A valid rows 0", with_field(contract, 6, 4, 0, 0)),
        ("reduction group 6", with_field(contract, 3, 24, 22, 6)),
        ("output lanes past the row",
         with_field(with_field(contract, 4, 28, 25, 15), 7, 7, 0, 16)),
        ("region of length 0", with_field(contract, 9, 29, 8, 0)),
        ("drain over A", contract[:14] + list(a.region())),
        ("LOOP trip 0", fm.loop(0, 0)),
        ("DMA count 0", with_field(src_load, 4, 15, 0, 0)),
        ("DMA row length 0", with_field(src_load, 3, 19, 0, 0)),
    ], load_a + load_b + load_c + loops


@case
def illegal_codes(seed):
    """Every error code of decode, each behind legal work and after a reset."""
    s = Session("illegal_codes", seed)
    lay = fp.Layout(s, 0x0100_0000)
    variants, setup = illegal_variants(s, lay)
    first = True
    for title, words in variants:
        if not first:
            s.reset()
        s.mark("illegal: " + title)
        start(s, fm.IRQ_ERROR, tail=s.head)
        load, store, _ = copy_job(s, lay, 48)
        s.push(setup + [load, store, words, store])
        s.kick()
        assert s.model.reg["ERR_CODE"] != 0, title
        wait_stop(s)
        first = False
    s.end()
    return s


@case
def dma_errors(seed):
    """SLVERR on a load and DECERR on a store in the middle of traffic."""
    s = Session("dma_errors", seed)
    lay = fp.Layout(s, 0x0100_0000)
    load1, store1, _ = copy_job(s, lay, 1000, rows=2)
    load2, store2, (src2, _, _) = copy_job(s, lay, 3000)
    s.errinj(src2 + 1000, src2 + 1100, 2, "R")
    start(s, fm.IRQ_ERROR)
    s.mark("read SLVERR")
    s.push([load1, store1, load2, store2])
    s.kick()
    wait_stop(s)
    s.errclr()
    s.reset()

    load3, store3, (_, word3, dst3) = copy_job(s, lay, 6000)
    reload = fm.dma_load(dst3, lay.take_umem(400), 6000)
    s.errinj(dst3 + 4000, dst3 + 4031, 3, "W")
    start(s, fm.IRQ_ERROR, tail=s.head)
    s.mark("write DECERR")
    s.push([load3, store3, reload])
    s.kick()
    wait_stop(s)
    s.errclr()
    s.end()
    return s


@case
def fetch_error(seed):
    """SLVERR on a command fetch after a completed batch."""
    s = Session("fetch_error", seed, ring_base=0x0080_0000, ring_size=256)
    lay = fp.Layout(s, 0x0100_0000)
    load, store, _ = copy_job(s, lay, 100)
    start(s, fm.IRQ_BARRIER | fm.IRQ_ERROR)
    s.run([load, store])
    first = s.head
    s.errinj(s.ring_base + 64 * (first % s.ring_size),
             s.ring_base + 64 * (first % s.ring_size) + 63, 2, "R")
    s.mark("fetch SLVERR")
    s.push([fm.nop(), fm.barrier(True)])
    s.kick()
    wait_stop(s)
    s.errclr()
    s.end()
    return s


def big_job(s, lay, kib):
    """A long load, a contraction on part of it and a store of the result."""
    length = kib * 1024
    src = lay.take_dram(length)
    s.place(src, s.random_bytes(length))
    word = lay.take_umem(length // 16)
    a, load_a = lay.matrix(fp.random_bf16(s.rng, (8, 16)), alloc_rows=32)
    c, load_c = lay.output(16, 8, False)
    b = fp.Matrix(np.zeros((16, 8), np.uint16), word, 1, 32)
    plan = fp.plan_os(a, "mk", b, "kn", c, row0=320)
    store = lay.store(c)
    return [fm.dma_load(src, word, length)] + load_a + load_c, plan.commands, store


def traffic_to_abort(name, seed):
    """A session that runs a short copy, then starts DMA and contraction traffic that an
    abort within 3,000 cycles cuts short. Returns the session and its layout.

    The late store waits for a contraction that waits for a 128 KiB load, which takes
    more than 4,000 cycles, so it cannot have started when the abort arrives.
    """
    s = Session(name, seed)
    lay = fp.Layout(s, 0x0100_0000)
    load, store, _ = copy_job(s, lay, 300, rows=4)
    start(s, fm.IRQ_BARRIER | fm.IRQ_ABORT_DONE)
    s.run([load, store])

    loads, work, late_store = big_job(s, lay, 128)
    early_load, early_store, _ = copy_job(s, lay, 4096)
    batch = [early_load, early_store] + loads + work + [late_store]
    s.mark("abort in traffic")
    s.kick_unfinished(batch)
    for words in batch[:-1]:
        if words[0] & 0xF in (fm.OP_CONTRACT, fm.OP_DMA_LOAD, fm.OP_DMA_STORE):
            s.forget_writes(words)
    s.model.dram_suspect.append(((late_store[14] | (late_store[15] & 0xFF) << 32),
                                 fm.field(late_store[15], 29, 8) * 16))
    return s, lay


@case
def abort_traffic(seed):
    """Abort with reads and writes in flight, then recovery and a clean run."""
    s, lay = traffic_to_abort("abort_traffic", seed)
    # Abort with reads and writes outstanding, within 3,000 cycles of the start
    s.abort_when(reads=2, writes=1, timeout=3000)
    recover_from_abort(s, 2500)

    s.mark("run after abort")
    load, store, _ = copy_job(s, lay, 500, rows=2)
    plan, loads2, stores2 = build_contraction(s, lay, (OS, "mk", "nk", 9, 7, 19, 0, False), 0)
    s.run([load, store] + loads2 + plan.commands + stores2)
    s.errors = [plan.check(s.model)]
    return finish(s)


@case
def reset_load(seed):
    """Reset in mid-traffic, a fetch straight after it, and the unified memory kept."""
    s = Session("reset_load", seed)
    lay = fp.Layout(s, 0x0100_0000)
    keep_src = lay.take_dram(2048)
    s.place(keep_src, s.random_bytes(2048))
    keep_word = lay.take_umem(128)
    start(s)
    s.run([fm.dma_load(keep_src, keep_word, 2048)])

    loads, work, store = big_job(s, lay, 64)
    early_load, early_store, _ = copy_job(s, lay, 4096)
    batch = [early_load, early_store] + loads + work + [store]
    s.mark("reset under load")
    s.kick_unfinished(batch)
    for words in batch:
        if words[0] & 0xF in (fm.OP_CONTRACT, fm.OP_DMA_LOAD, fm.OP_DMA_STORE):
            s.forget_writes(words)
    s.idle(700)
    s.reset(3)

    # First cycle after reset: the ring registers are back at base 0 and one slot
    s.write("RING_HEAD", 1)
    s.write("CTRL", 1)
    s.place(0, fm.command_bytes(fm.barrier(True)))
    s.model.reg["RING_HEAD"] = 1
    s.model.reg["CTRL"] = 1
    s.write("IRQ_ENABLE", fm.IRQ_BARRIER)
    s.model.reg["IRQ_ENABLE"] = fm.IRQ_BARRIER
    s.model.run_ring()
    s.wait_irq(3000)
    s.read("BARRIER_INDEX")
    s.read("BARRIER_COUNT")
    s.write("IRQ_STATUS", fm.IRQ_BARRIER)
    s.model.reg["IRQ_STATUS"] = 0
    s.write("CTRL", 0)

    s.mark("run after reset")
    s.ring_setup(tail=s.head)
    s.enable()
    dst = lay.take_dram(2048 + 256) + 64
    prefill(s, dst, 2048)
    plan, loads2, stores2 = build_contraction(s, lay, (WS, "mk", "kn", 6, 9, 14, 0, True), 0)
    s.run([fm.dma_store(dst, keep_word, 2048)] + loads2 + plan.commands + stores2)
    s.errors = [plan.check(s.model)]
    return finish(s)


# Registers and ring


@case
def prec_busy(seed):
    """PREC refused while busy and with a reserved field, accepted when idle."""
    s = Session("prec_busy", seed)
    lay = fp.Layout(s, 0x0100_0000)
    load, store, _ = copy_job(s, lay, 8192, rows=2)
    start(s)
    s.write("PREC", 0x15)
    s.model.reg["PREC"] = 0x15
    s.push([load, store, fm.barrier(True)])
    budget = s.kick()
    s.idle(20)
    s.read("STATUS", 0, fm.STATUS_IDLE)
    s.write_refused("PREC", 0x00)
    s.read("PREC")
    s.wait_irq(budget)
    s.write("IRQ_STATUS", fm.IRQ_BARRIER)
    s.poll("STATUS", fm.STATUS_IDLE, fm.STATUS_IDLE, 5000)
    s.write("PREC", 0x2A)
    s.model.reg["PREC"] = 0x2A
    s.read("PREC")
    s.write_refused("PREC", 0xC0)
    s.write_refused("PREC", 0x03)
    s.read("PREC")
    s.end()
    return s


@case
def registers(seed):
    """Reset values, refused writes and PSLVERR on unmapped offsets."""
    s = Session("registers", seed)
    counters = ("MAC_BUSY", "CONFLICT", "DMA_STALL")
    for name in ("ID", "VERSION", "CTRL", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "PREC",
                 "RING_BASE_LO", "RING_BASE_HI", "RING_SIZE", "RING_HEAD", "RING_TAIL",
                 "ERR_CODE", "ERR_INDEX", "ERR_NEXT", "NAN_INDEX", "BARRIER_INDEX",
                 "BARRIER_COUNT"):
        s.read(name)
    s.read("CYCLES_LO", 0, 0)
    s.read("CYCLES_HI", 0)
    for name in counters:
        s.read(name + "_LO", 0)
        s.read(name + "_HI", 0)
    for offset in (0x01C, 0x034, 0x038, 0x03C, 0x058, 0x07C, 0x0A0, 0x100, 0x800, 0xFFC):
        s.read_refused(offset)
        s.write_refused(offset, 0xFFFFFFFF)
    for name in ("ID", "VERSION", "STATUS", "ERR_CODE", "BARRIER_COUNT", "CYCLES_LO"):
        s.write_refused(name, 0x5A5A5A5A)
        s.read(name, s.model.reg.get(name, 0), 0 if name == "CYCLES_LO" else 0xFFFFFFFF)
    s.write("RING_BASE_LO", 0xFFFFFFFF)
    s.read("RING_BASE_LO", 0xFFFFFFC0)
    s.write("RING_BASE_HI", 0xA5)
    s.read("RING_BASE_HI", 0xA5, 0xFF)
    for bad in (0, 3, 96, 0x20000):
        s.write_refused("RING_SIZE", bad)
    s.read("RING_SIZE", 1)
    s.write("RING_SIZE", 0x10000)
    s.read("RING_SIZE", 0x10000)
    s.write("RING_TAIL", 0x1234)
    s.write("RING_HEAD", 0x1234)
    s.write("IRQ_ENABLE", 0xF)
    s.read("IRQ_ENABLE", 0xF)
    s.write("CTRL", 4)
    s.read("CTRL", 0, 0x7)
    s.read("MAC_BUSY_LO", 0)

    # Ring registers refuse writes while enabled, RING_HEAD takes them
    s.write("CTRL", 1)
    s.write_refused("RING_BASE_LO", 0x40)
    s.write_refused("RING_BASE_HI", 0x1)
    s.write_refused("RING_SIZE", 4)
    s.write_refused("RING_TAIL", 0)
    s.write("RING_HEAD", 0x1234)
    s.read("RING_BASE_LO", 0xFFFFFFC0)
    s.read("RING_SIZE", 0x10000)
    s.read("RING_TAIL", 0x1234)
    s.read("STATUS", fm.STATUS_IDLE, 0x1F)
    s.write("CTRL", 0)
    s.write("IRQ_STATUS", 0xF)
    s.read("IRQ_STATUS", 0)

    # A reset brings every register back
    s.reset(2)
    s.read("RING_SIZE", 1)
    s.read("RING_BASE_LO", 0)
    s.read("IRQ_ENABLE", 0)
    s.read("STATUS", 1, 0x1F)
    s.end()
    return s


@case
def barrier_laps(seed):
    """Barrier indices across three laps of a 64-slot ring and the 32-bit index wrap."""
    base = 0x01_0000_0800
    s = Session("barrier_laps", seed, ring_base=base, ring_size=64)
    lay = fp.Layout(s, 0x0100_0000)
    load, store, _ = copy_job(s, lay, 96, rows=2)
    tail = 0xFFFFFFD0
    lap = []
    for slot_offset in range(64):
        index = tail + slot_offset
        slot = index % 64
        if slot == 20:
            lap.append(load)
        elif slot == 21:
            lap.append(store)
        elif slot in (15, 47):
            lap.append(fm.barrier(False))
        elif slot == 63:
            lap.append(fm.barrier(True))
        else:
            lap.append(fm.nop())
    start(s, tail=tail)
    for number in range(3):
        s.mark("lap %d" % number)
        s.push(lap)
        budget = s.kick()
        s.poll("BARRIER_COUNT", 0xFFFFFFFF, s.model.reg["BARRIER_COUNT"], budget)
        s.read("BARRIER_INDEX")
        s.read("RING_TAIL", s.model.reg["RING_TAIL"])
        s.read("IRQ_STATUS", fm.IRQ_BARRIER, fm.IRQ_BARRIER)
        s.write("IRQ_STATUS", fm.IRQ_BARRIER)
        s.model.reg["IRQ_STATUS"] = 0
    return finish(s)


# Reference layer


def tt_case(name, seed, ranks):
    s = Session(name, seed, ring_size=4096)
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0000)
    loads, work, stores, check = fp.tt_layer(s, lay, ranks)
    start(s)
    s.mark("reference layer, ranks %s" % (ranks,))
    s.run(loads + work + stores)
    s.tt_errors = check(s.model)
    s.errors = list(s.tt_errors.values())
    return finish(s)


@case
def ttlayer_small(seed):
    """Reference layer forward and backward at ranks 8."""
    return tt_case("ttlayer_small", seed, (8, 8, 8, 1))


@case
def ttlayer_mixed(seed):
    """Reference layer at ranks 24, 16, 8, 2: blocks tiled row by row, split nests, band routes."""
    return tt_case("ttlayer_mixed", seed, (24, 16, 8, 2))


@case
def ttlayer_r32(seed):
    """Reference layer forward and backward at the largest ranks. Slow."""
    return tt_case("ttlayer_r32", seed, (32, 32, 32, 1))
