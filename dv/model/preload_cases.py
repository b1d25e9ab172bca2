"""Stationary preloads beside compute, mode changes, and aborts during preload or conflicts."""

import numpy as np

import fnp_model as fm
import fnp_plan as fp
from cases import IS, OS, WS, build_contraction, case, finish, start
from fnp_case import Session
from perf_cases import (CTRL_COUNTER_CLEAR, STRIDE_A, STRIDE_AREA, STRIDE_B, STRIDE_OUT,
                        b2b_os_step, measure, resident_session, rows_innermost, slot_base,
                        stride_contract)
from signoff_cases import (CTRL_ENABLE, abort, completed, either_area, four_engine_layout,
                           store_area)

# Layouts (A, B) of a one-pass stationary job. The held operand, B in WS and A in IS, is
# K-last in the last two.
WS_LAYOUTS = (("mk", "kn"), ("km", "kn"), ("mk", "nk"), ("km", "nk"))
IS_LAYOUTS = (("km", "nk"), ("km", "kn"), ("mk", "nk"), ("mk", "kn"))


class Job:
    """A WS or IS contraction of one pass (K at most 8) held in two slots from slot base
    2 * pair (modulo 4, so a pair of 1.5 takes slots 3 and 0)."""

    def __init__(self, s, lay, mode, layouts, outer, inner, k, row0, pair, fast=True,
                 fp32=False):
        M, N = (outer, inner) if mode == WS else (inner, outer)
        self.plan, self.loads, self.stores = build_contraction(
            s, lay, (mode,) + tuple(layouts) + (M, N, k, 0, fp32), row0)
        commands = self.plan.commands
        if fast:
            commands = rows_innermost(commands)
        commands = slot_base(commands, int(2 * pair) % 4)
        split = next(n for n, words in enumerate(commands)
                     if words[0] & 0xF == fm.OP_CONTRACT and fm.field(words[0], 16, 16)) + 1
        self.preload = commands[:split]
        self.compute = commands[split:]


def repeated(commands, times):
    """The same preload with one more loop level outside, which runs it times over on the
    same blocks and slots, so the values it leaves are those of one run."""
    commands = [list(words) for words in commands]
    contract = commands[-1]
    depth = fm.field(contract[3], 27, 25)
    contract[3] = (contract[3] & ~(0x7 << 25)) | ((depth + 1) << 25)
    return commands[:-1] + [fm.loop(depth, times), contract]


def held_inner_limit(mode, layouts):
    held = layouts[1] if mode == WS else layouts[0]
    return 16 if held in ("nk", "mk") else 64


class Rows:
    """Accumulation rows taken in turn. The results of a batch are checked before the
    next batch takes its rows again from row 0."""

    def __init__(self):
        self.next = 0

    def left(self):
        return fm.ACC_ROWS - self.next

    def take(self, count):
        if self.next + count > fm.ACC_ROWS:
            raise fm.CaseError("accumulation rows used up")
        row = self.next
        self.next += count
        return row


def random_job(s, lay, rng, rows, mode, pair):
    layouts = WS_LAYOUTS[int(rng.integers(0, 4))] if mode == WS else \
        IS_LAYOUTS[int(rng.integers(0, 4))]
    outer = int(rng.integers(1, 41))
    inner = int(rng.integers(1, held_inner_limit(mode, layouts) + 1))
    k = int(rng.integers(1, 9))
    row0 = rows.take(fp.outer_padded(outer, True) + 16)
    return Job(s, lay, mode, layouts, outer, inner, k, row0, pair, fast=bool(rng.random() < 0.7),
               fp32=bool(rng.random() < 0.5))


def small_os(s, lay, rng, rows):
    m, n, k = (int(x) for x in rng.integers(2, 20, 3))
    plan, loads, stores = build_contraction(s, lay, (OS, "mk", "kn", m, n, k, 0, False),
                                            rows.take(32))
    return plan, loads, stores


def run_batches(s, batches, loads, stores):
    """Loads, then each batch of (plans, work) with its plans checked after it, then the
    stores of every output."""
    start(s)
    s.mark(s.name + " operands")
    s.run(loads)
    s.errors = []
    for number, (plans, work) in enumerate(batches):
        s.mark("%s batch %d" % (s.name, number))
        s.run(work)
        if s.model.reg["ERR_CODE"]:
            raise fm.CaseError("command %d is illegal" % s.model.reg["ERR_INDEX"])
        s.errors += [plan.check(s.model) for plan in plans]
    s.mark(s.name + " outputs")
    s.run(stores)
    return finish(s)


# Random mixes


@case
def preload_mix(seed):
    """Random WS and IS jobs on slot pairs 0-1 and 2-3 in turn, so that each preload can
    run beside the compute before it. Some jobs preload both pairs before computing, and
    some have an OS contraction between a preload and its compute."""
    s = Session("preload_mix", seed)
    lay = fp.Layout(s, 0x0100_0000)
    rng = np.random.default_rng(3000 + seed)
    loads, stores, batches = [], [], []
    mode = WS
    pair = 0
    for _ in range(3):
        rows = Rows()
        plans, work = [], []
        # A job takes at most 56 rows, an OS contraction 32
        while rows.left() >= 2 * 56 + 32:
            if rng.random() < 0.3:
                mode = IS if mode == WS else WS
            shape = rng.random()
            first = random_job(s, lay, rng, rows, mode, pair)
            plans.append(first.plan)
            loads += first.loads
            stores += first.stores
            if shape < 0.2:
                # Both pairs preloaded before either computes
                second = random_job(s, lay, rng, rows, mode, 1 - pair)
                plans.append(second.plan)
                loads += second.loads
                stores += second.stores
                work += first.preload + second.preload + first.compute + second.compute
            elif shape < 0.35:
                # The held values stay in their slots across an OS contraction
                plan, os_loads, os_stores = small_os(s, lay, rng, rows)
                plans.append(plan)
                loads += os_loads
                stores += os_stores
                work += first.preload + plan.commands + first.compute
            else:
                work += first.preload + first.compute
                pair = 1 - pair
        batches.append((plans, work))
    return run_batches(s, batches, loads, stores)


# Slot order


def late_operand(s, lay, size):
    """A load that every later load waits behind in the DMA load queue."""
    source = lay.take_dram(size)
    s.place(source, s.random_bytes(size))
    return fm.dma_load(source, lay.take_umem(size // 16), size)


@case
def preload_order(seed):
    """Compute on slots 0 and 1 (c1), preload of 2 and 3 (c2), compute on 2 and 3 (c3)
    and preload of 0 and 1 (c4), then compute on 0 and 1 with the new values. c1 streams
    an operand whose load waits behind a 32 KiB load, so it starts late, and a 16 KiB
    load beside it takes banks from its fetches. c4 must wait for its last step.
    WS, then IS with an IS job after it, then WS again."""
    s = Session("preload_order", seed)
    lay = fp.Layout(s, 0x0100_0000)
    resident, stores, batches = [], [], []
    for mode, layouts in ((WS, ("mk", "kn")), (IS, ("km", "nk")), (WS, ("km", "nk"))):
        rows = Rows()
        plans, work = [], []
        c1 = Job(s, lay, mode, layouts, 256, 16, 8, rows.take(272), 0)
        c2 = Job(s, lay, mode, layouts, 24, 12, 7, rows.take(40), 1)
        c4 = Job(s, lay, mode, layouts, 40, 16, 8, rows.take(56), 0)
        for job in (c1, c2, c4):
            plans.append(job.plan)
            stores += job.stores
        # The streamed operand of c1 is loaded in the batch, behind a long load
        stream_loads = c1.loads[:2] if mode == WS else c1.loads[2:4]
        resident += [words for words in c1.loads if words not in stream_loads]
        resident += c2.loads + c4.loads
        # A second load lands in the unified memory while c1 computes, so some of
        # c1's fetches lose banks to it and arrive late
        late, beside = late_operand(s, lay, 32 * 1024), late_operand(s, lay, 16 * 1024)
        work += [late] + stream_loads + [beside]
        work += c1.preload + c1.compute + c2.preload + c2.compute + c4.preload + c4.compute
        if mode == IS:
            between = Job(s, lay, IS, ("mk", "kn"), 8, 9, 5, rows.take(24), 1)
            plans.append(between.plan)
            resident += between.loads
            stores += between.stores
            work += between.preload + between.compute
        batches.append((plans, work))
    return run_batches(s, batches, resident, stores)


@case
def preload_inflight(seed):
    """A preload into a slot whose last compute step is still in the engines: short
    computes of one to five rows, each followed at once by a new preload of the same
    slots, in WS and IS and across a change between them, slot sets that wrap modulo 4 or
    share one slot with the next preload, and jobs of one slot each."""
    s = Session("preload_inflight", seed)
    lay = fp.Layout(s, 0x0100_0000)
    rows = Rows()
    plans, loads, work, stores = [], [], [], []
    sequence = [(WS, ("mk", "kn"), 1), (WS, ("km", "nk"), 2), (WS, ("mk", "kn"), 3),
                (IS, ("km", "nk"), 1), (IS, ("mk", "kn"), 4), (IS, ("km", "kn"), 2),
                (WS, ("mk", "nk"), 1), (IS, ("km", "nk"), 5), (WS, ("mk", "kn"), 2)]
    for number, (mode, layouts, outer) in enumerate(sequence):
        job = Job(s, lay, mode, layouts, outer, 16 - number, 8, rows.take(16), 0,
                  fast=number % 2 == 0, fp32=number % 3 == 1)
        plans.append(job.plan)
        loads += job.loads
        stores += job.stores
        work += job.preload + job.compute

    # A compute on slots 3 and 0, whose slot increment wraps, then preloads of slots 0
    # and 1, and of 2 and 3 with a compute on 1 and 2 before them
    for mode, layouts in ((WS, ("mk", "kn")), (IS, ("km", "nk"))):
        wrapped = Job(s, lay, mode, layouts, 2, 11, 8, rows.take(16), 1.5)
        after = Job(s, lay, mode, layouts, 3, 10, 8, rows.take(16), 0)
        middle = Job(s, lay, mode, layouts, 1, 9, 8, rows.take(16), 0.5)
        last = Job(s, lay, mode, layouts, 2, 12, 8, rows.take(16), 1)
        for job in (wrapped, after, middle, last):
            plans.append(job.plan)
            loads += job.loads
            stores += job.stores
        work += (wrapped.preload + wrapped.compute + after.preload + after.compute
                 + middle.preload + middle.compute + last.preload + last.compute)

    # One slot a job (K of 4 or less), so that the next preload writes the very slot that
    # the last compute step reads, in the same orientation and across WS and IS
    single = [(WS, ("mk", "kn"), 0), (IS, ("km", "nk"), 0), (WS, ("km", "kn"), 0),
              (WS, ("mk", "nk"), 0), (IS, ("mk", "kn"), 0), (IS, ("km", "nk"), 0),
              (WS, ("mk", "kn"), 1.5), (IS, ("km", "kn"), 1.5), (WS, ("mk", "kn"), 1.5)]
    for number, (mode, layouts, pair) in enumerate(single):
        job = Job(s, lay, mode, layouts, 1 + number % 2, 13 - number, 3 + number % 2,
                  rows.take(16), pair, fp32=number % 2 == 1)
        plans.append(job.plan)
        loads += job.loads
        stores += job.stores
        work += job.preload + job.compute
    return run_batches(s, [(plans, work)], loads, stores)


# A layout switch on data still being written back, across mode changes


def drained(c, rows, cols):
    """The drained output c, as an operand of rows x cols in its stored order."""
    m = fp.Matrix(np.zeros((rows, cols), np.uint16), c.base, c.pitch, c.alloc_rows)
    return m


@case
def preload_layout_switch(seed):
    """Each result is read by the next contraction in the other layout while it is still
    being written back, and the mode changes at every step: OS, then WS holding the OS
    result transposed, then IS holding the WS result transposed, then OS reading the IS
    result as K-last A."""
    s = Session("preload_layout_switch", seed)
    lay = fp.Layout(s, 0x0100_0000)
    rng = s.rng
    rows = Rows()

    # OS: C1 = A1 B1, 12 x 7, drained BF16 as 12 rows of 7
    a1, load_a1 = lay.matrix(fp.random_bf16(rng, (12, 20)), alloc_rows=32)
    b1, load_b1 = lay.matrix(fp.random_bf16(rng, (20, 7)), alloc_rows=32)
    c1, load_c1 = lay.output(16, 7, False)
    p1 = fp.plan_os(a1, "mk", b1, "kn", c1, row0=rows.take(16))

    # WS: C2 = A2 C1^T, C1 held as a K-last B ("nk", N = 12, K = 7), fetched transposed
    a2, load_a2 = lay.matrix(fp.random_bf16(rng, (30, 7)), alloc_rows=48)
    c2, load_c2 = lay.output(32, 12, False)
    p2 = fp.plan_stationary(WS, a2, "mk", drained(c1, 12, 7), "nk", c2, row0=rows.take(48))

    # IS: C3 = (C2 B3)^T, C2 held as a K-last A ("mk", M = 30, K = 12), split into two
    # row blocks of 15 so that each fits the 16 held lanes
    b3, load_b3 = lay.matrix(fp.random_bf16(rng, (12, 9)), alloc_rows=32)
    c3, load_c3 = lay.output(16, 16, False)
    c3b, load_c3b = lay.output(16, 16, False)
    top = fp.view(drained(c2, 30, 12), 0, 0, 15, 12)
    bottom = fp.view(drained(c2, 30, 12), 15, 0, 15, 12)
    p3 = fp.plan_stationary(IS, top, "mk", b3, "kn", c3, row0=rows.take(32))
    p3b = fp.plan_stationary(IS, bottom, "mk", b3, "kn", c3b, row0=rows.take(32))

    # OS: C4 = C3 B4 with C3 (9 x 15) read as a K-last A
    b4, load_b4 = lay.matrix(fp.random_bf16(rng, (15, 10)), alloc_rows=32)
    c4, load_c4 = lay.output(16, 10, True)
    p4 = fp.plan_os(drained(c3, 9, 15), "mk", b4, "kn", c4, row0=rows.take(16), fp32=True)

    loads = (load_a1 + load_b1 + load_c1 + load_a2 + load_c2 + load_b3 + load_c3 + load_c3b
             + load_b4 + load_c4)
    work = p1.commands + p2.commands + p3.commands + p3b.commands + p4.commands
    stores = [lay.store(c) for c in (c1, c2, c3, c3b, c4)]
    start(s)
    s.mark("operands")
    s.run(loads)
    s.mark("OS, WS, IS, OS on results being written back")
    s.run(work + stores)
    if s.model.reg["ERR_CODE"]:
        raise fm.CaseError("command %d is illegal" % s.model.reg["ERR_INDEX"])
    s.errors = [p1.check(s.model)]
    return finish(s)


# Abort with a preload and a compute in flight


@case
def preload_abort(seed):
    """Abort while a WS compute streams on slots 0 and 1 and the preload of slots 2 and 3
    follows it, started once MAC_BUSY grows past 64 steps. The same work then runs again
    without a reset, preloads included, and must come out exact. Kept to the four-engine
    build."""
    s = Session("preload_abort", seed)
    lay = fp.Layout(s, 0x0100_0000)
    rows = Rows()
    # The slot level innermost spaces the updates of a row, so the long compute runs for
    # about 2,000 cycles and outlasts the fetch of the commands behind it
    long_job = Job(s, lay, WS, ("mk", "kn"), 448, 16, 8, rows.take(464), 0, fast=False)
    next_job = Job(s, lay, WS, ("mk", "kn"), 24, 16, 7, rows.take(40), 1)
    four_engine_layout(lay)
    start(s, fm.IRQ_BARRIER | fm.IRQ_ABORT_DONE)
    s.mark("operands")
    s.run(long_job.loads + next_job.loads)

    # The preload of slots 2 and 3 runs its 8 steps 100 times over, so that it is still
    # in flight beside the long compute when the abort comes
    work = (long_job.preload + long_job.compute + repeated(next_job.preload, 100)
            + next_job.compute)
    s.mark("abort with a compute and a preload in flight")
    scratch = completed(s, work)
    s.write("CTRL", CTRL_ENABLE | CTRL_COUNTER_CLEAR)
    s.kick_unfinished(work)
    for words in work:
        if words[0] & 0xF == fm.OP_CONTRACT:
            s.forget_writes(words)
    # Every command fetched, so the preload of slots 2 and 3 has reached the engines'
    # side before the abort
    s.poll("RING_TAIL", 0xFFFFFFFF, s.head, 5000)
    abort(s, counter="MAC_BUSY", minimum=64)
    s.mark("outputs after the abort")
    outputs = []
    for job in (long_job, next_job):
        c = job.plan.c
        store, dram = store_area(s, lay, c.base, c.words)
        outputs.append((store, dram, c))
    s.run([store for store, _, _ in outputs])
    for _, dram, c in outputs:
        either_area(s, scratch, c.base, c.words, dram)

    s.mark("the same work again")
    s.run(work + long_job.stores + next_job.stores)
    s.errors = [long_job.plan.check(s.model), next_job.plan.check(s.model)]
    return finish(s)


# Abort and its clear at once while a fetch waits on bank conflicts


@case
def abort_conflict(seed):
    """An OS contraction whose every step fetches a transposed A and B block at row
    stride 16, which collide in the bank map. ABORT is written once CONFLICT grows, and
    CTRL is cleared in the next access. Then the same contraction and another one run and
    must come out exact."""
    s = Session("abort_conflict", seed)
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x6000)
    operands = []
    for base in (STRIDE_A, STRIDE_B):
        source = lay.take_dram(STRIDE_AREA * 16)
        s.place_bf16(source, lay.background(STRIDE_AREA * 8))
        operands.append(fm.dma_load(source, base, STRIDE_AREA * 16))
    conflicting = stride_contract(0, 16, True, 2048)
    start(s, fm.IRQ_BARRIER | fm.IRQ_ABORT_DONE)
    s.mark("operands")
    s.run(operands)

    s.mark("abort and clear while a fetch loses banks")
    s.write("CTRL", CTRL_ENABLE | CTRL_COUNTER_CLEAR)
    s.kick_unfinished(conflicting)
    s.forget_writes(conflicting[-1])
    s.abort_when(counter="CONFLICT", minimum=8)
    # ABORT stays set until ABORT_DONE, whatever this write says
    s.write("CTRL", 0)
    s.poll("STATUS", fm.STATUS_ABORTING, 0, 2100)
    s.write("CTRL", 0)
    s.model.reg["CTRL"] = 0
    s.read("CTRL", 0, 0x7)
    s.read("STATUS", fm.STATUS_IDLE, 0x1F)
    s.read("IRQ_STATUS", fm.IRQ_ABORT_DONE, fm.IRQ_ABORT_DONE)
    s.write("IRQ_STATUS", fm.IRQ_ABORT_DONE)
    s.model.reg["IRQ_STATUS"] = 0
    s.read("ERR_CODE", 0)
    s.ring_setup(tail=s.head)
    s.enable()

    s.mark("the conflicting contraction and another one after the abort")
    plan, loads, stores = build_contraction(s, lay, (OS, "km", "nk", 20, 13, 29, 0, False), 0)
    out_dram = lay.take_dram(256 * 16 + 64) + 32
    s.run(loads + conflicting + plan.commands + stores
          + [fm.dma_store(out_dram, STRIDE_OUT, 256 * 16)])
    s.errors = [plan.check(s.model)]
    return finish(s)


# Cost of mode changes


MODE_SHAPE = 128


@case
def perf_modes(seed):
    """Two windows that both start with a WS preload of slots 0 and 1 and an IS preload of
    slots 2 and 3. The first then holds one tiled OS contraction, the second the same
    contraction followed by WS and IS compute on the preloaded slots and another OS
    contraction. The second window less the first, less the compute steps it adds, is
    the cost of the mode changes OS to WS to IS to OS. Two more windows leave out the IS
    or the WS compute and give OS to WS to OS and OS to IS to OS."""
    s = resident_session("perf_modes", seed)
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0000)
    M, K, N = 128, 32, 96
    a, load_a = lay.matrix(fp.random_bf16(s.rng, (M, K)), alloc_rows=M)
    b, load_b = lay.matrix(fp.random_bf16(s.rng, (K, N)), alloc_rows=K)
    loads = load_a + load_b
    acc_rows = fp.AccRows()
    os_steps, checks, stores, jobs = [], [], [], []

    def os_step(index):
        work, load, store, check = b2b_os_step(s, lay, acc_rows, a, b, index)
        os_steps.append(work)
        loads.extend(load)
        stores.extend(store)
        checks.append(check)

    # Rows in turn, so that no two commands of the second window share one
    os_step(0)
    os_step(1)
    for mode, layouts, pair in ((WS, ("mk", "kn"), 0), (IS, ("km", "kn"), 1)):
        job = Job(s, lay, mode, layouts, MODE_SHAPE, MODE_SHAPE, 8, acc_rows.take(MODE_SHAPE),
                  pair)
        loads.extend(job.loads)
        stores.extend(job.stores)
        checks.append(job.plan.check)
        jobs.append(job)
    os_step(2)
    ws, is_ = jobs
    preloads = ws.preload + is_.preload

    start(s)
    s.mark("operands")
    s.run(loads)
    # The last two windows run the commands of the chain again with one stationary mode
    # left out, which changes none of their results
    between = os_steps[1], os_steps[2]
    for label, work in (("one", preloads + os_steps[0]),
                        ("chain", preloads + between[0] + ws.compute + is_.compute + between[1]),
                        ("ws", preloads + between[0] + ws.compute + between[1]),
                        ("is", preloads + between[0] + is_.compute + between[1])):
        s.mark(label)
        first = len(s.model.contract_log)
        measure(s, label, work)
        log = s.model.contract_log[first:]
        s.figure(label + "_preload_steps",
                 sum(entry["steps"] - entry["compute_steps"] for entry in log))
    s.run(stores)
    if s.model.reg["ERR_CODE"]:
        raise fm.CaseError("command %d is illegal" % s.model.reg["ERR_INDEX"])
    s.errors = [check(s.model) for check in checks]
    return finish(s)
