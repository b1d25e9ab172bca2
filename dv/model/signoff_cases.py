"""Sign-off cases: aborts with bursts and accumulations in flight, and exact counter values."""

import copy

import fnp_model as fm
import fnp_plan as fp
import fnp_watch as fw
from cases import IS, OS, WS, build_contraction, case, copy_job, finish, padded, prefill, start
from cases import CTRL_ENABLE, recover_from_abort, wait_stop
from fnp_case import Session
from perf_cases import CTRL_COUNTER_CLEAR, resident_session

# The abort cases also run in the four-engine build, whose unified memory has
# 4 x 2048 words. Addresses above it alias, so every word they use stays below.
FOUR_ENGINE_WORDS = 4 * 2048

# DMA traffic of an abort: 64 rows of 1 KiB each way, all on the same 64 words of
# the unified memory, so the AXI port is busy for thousands of cycles while the
# unified memory holds only two small areas.
FLIGHT_ROWS = 64
FLIGHT_ROW_BYTES = 1024
FLIGHT_WORDS = FLIGHT_ROW_BYTES // 16


def four_engine_layout(lay):
    if lay.umem > FOUR_ENGINE_WORDS:
        raise fm.CaseError("unified memory in use up to word %x, above the four-engine build"
                           % lay.umem)


def area(s, lay, words):
    """A unified-memory area loaded with random words."""
    source = lay.take_dram(words * 16)
    s.place(source, s.random_bytes(words * 16))
    base = lay.take_umem(words)
    return base, fm.dma_load(source, base, words * 16)


def flight_dma(s, lay, load_target, store_source):
    """A long load whose rows all carry the same data, and a long store of one area.

    Each word of the load target and each DRAM granule of the store therefore ends
    either as it was or as the command leaves it, wherever the abort cuts them.
    """
    row = s.random_bytes(FLIGHT_ROW_BYTES)
    source = lay.take_dram(FLIGHT_ROWS * FLIGHT_ROW_BYTES)
    for number in range(FLIGHT_ROWS):
        s.place(source + number * FLIGHT_ROW_BYTES, row)
    target = lay.take_dram(FLIGHT_ROWS * FLIGHT_ROW_BYTES + 256) + 64
    prefill(s, target, FLIGHT_ROWS * FLIGHT_ROW_BYTES)
    shape = dict(counts=(FLIGHT_ROWS, 1, 1), umem_strides=(0, 0, 0),
                 dram_strides=(FLIGHT_ROW_BYTES, 0, 0))
    load = fm.dma_load(source, load_target, FLIGHT_ROW_BYTES, **shape)
    store = fm.dma_store(target, store_source, FLIGHT_ROW_BYTES, **shape)
    return load, store, target


def completed(s, commands):
    """The model state as the commands would leave it if they all ran to the end."""
    scratch = copy.deepcopy(s.model)
    index = s.head
    for words in commands:
        scratch.execute(index, words)
        index = (index + 1) & 0xFFFFFFFF
    return scratch


def cut_short(s, commands, **state):
    """Start commands and abort them once the ports show the given state. A counter in
    the state counts from a clear just before the start."""
    scratch = completed(s, commands)
    if state.get("counter"):
        s.write("CTRL", CTRL_ENABLE | CTRL_COUNTER_CLEAR)
    s.kick_unfinished(commands)
    for words in commands:
        if words[0] & 0xF in (fm.OP_CONTRACT, fm.OP_DMA_LOAD, fm.OP_DMA_STORE):
            s.forget_writes(words)
    abort(s, **state)
    return scratch


def abort(s, **state):
    """Abort once the ports show the state, check what the specification defines
    afterwards, and return to idle."""
    s.abort_when(**state)
    recover_from_abort(s, 2100)


def either_area(s, scratch, base, words, dram):
    """After a store of an area to DRAM, each word that a cut command may have written
    holds its old value or the one the command leaves."""
    for offset in range(words):
        word = (base + offset) % fm.UMEM_WORDS
        if not s.model.umem.unknown[word].any():
            continue
        old = s.model.umem.data[word]
        # A word the command never writes stays undefined in the scratch model
        new = old if scratch.umem.unknown[word].any() else scratch.umem.data[word]
        s.either_word(dram + 16 * offset, old, new)


def either_dram(s, scratch, address, length):
    """Every DRAM granule of a cut store holds its old or its new value."""
    first = address // 16
    last = (address + length - 1) // 16
    for granule in range(first, last + 1):
        old, _ = s.model.dram.read(granule * 16, 16)
        new, new_unknown = scratch.dram.read(granule * 16, 16)
        if new_unknown.any():
            raise fm.CaseError("granule %x has no defined outcome" % (granule * 16))
        s.either_word(granule * 16, old, new)


def store_area(s, lay, base, words):
    dram = lay.take_dram(words * 16 + 256) + 64
    prefill(s, dram, words * 16)
    return fm.dma_store(dram, base, words * 16), dram


# Aborts in flight


@case
def abort_bursts(seed):
    """Abort with read and write bursts outstanding, then a clean four-engine run."""
    s = Session("abort_bursts", seed)
    lay = fp.Layout(s, 0x0100_0000)
    load_target, load_background = area(s, lay, FLIGHT_WORDS)
    store_source, store_data = area(s, lay, FLIGHT_WORDS)
    load, store, store_target = flight_dma(s, lay, load_target, store_source)
    check_store, check_dram = store_area(s, lay, load_target, FLIGHT_WORDS)
    start(s, fm.IRQ_BARRIER | fm.IRQ_ABORT_DONE)
    s.mark("operands")
    s.run([load_background, store_data])

    s.mark("abort with bursts in flight")
    scratch = cut_short(s, [load, store], reads=8, writes=2)
    s.mark("run after abort")
    s.run([check_store])
    either_area(s, scratch, load_target, FLIGHT_WORDS, check_dram)
    either_dram(s, scratch, store_target, FLIGHT_ROWS * FLIGHT_ROW_BYTES)

    copy_load, copy_store, _ = copy_job(s, lay, 700, rows=2)
    plan, loads, stores = build_contraction(s, lay, (OS, "km", "kn", 12, 10, 40, 0, False), 0)
    four_engine_layout(lay)
    s.run([copy_load, copy_store] + loads + plan.commands + stores)
    s.errors = [plan.check(s.model)]
    return finish(s)


def stationary_stream(s, lay, rows, fp32=False):
    """WS contraction of a long A (rows x 16, K-last) with a 16 x 16 B held in the
    engines. Every compute step updates one accumulation row, so updates stream into
    the accumulation memory for as long as the command runs."""
    a, load_a = lay.matrix(fp.random_bf16(s.rng, (rows, 16)), alloc_rows=padded(rows))
    b, load_b = lay.matrix(fp.random_bf16(s.rng, (16, 16)), alloc_rows=32)
    c, load_c = lay.output(rows, 16, fp32)
    plan = fp.plan_stationary(WS, a, "mk", b, "kn", c, row0=0, fp32=fp32)
    return plan, load_a + load_b + load_c, c


def accumulate_setup(name, seed):
    s = Session(name, seed)
    lay = fp.Layout(s, 0x0100_0000)
    plan, loads, c = stationary_stream(s, lay, 448)
    load_target, load_background = area(s, lay, FLIGHT_WORDS)
    store_source, store_data = area(s, lay, FLIGHT_WORDS)
    load, store, store_target = flight_dma(s, lay, load_target, store_source)
    four_engine_layout(lay)
    start(s, fm.IRQ_BARRIER | fm.IRQ_ABORT_DONE)
    s.mark("operands")
    s.run(loads + [load_background, store_data])
    return s, lay, plan, c, (load, store, load_target, store_target)


def restart(s):
    s.reset()
    start(s, fm.IRQ_BARRIER | fm.IRQ_ABORT_DONE, tail=s.head)


@case
def abort_accumulate(seed):
    """Abort while a contraction updates the accumulation memory, once with DMA bursts
    in flight beside it and once alone, each checked through DMA stores afterwards.
    A reset follows each abort, and the contraction then runs again on the operands
    left in the unified memory."""
    s, lay, plan, c, (load, store, load_target, store_target) = accumulate_setup(
        "abort_accumulate", seed)

    s.mark("abort with accumulations and bursts in flight")
    scratch = cut_short(s, plan.commands + [load, store], reads=4, writes=2, counter="MAC_BUSY",
                        minimum=64)
    s.mark("drained rows and loaded words after the abort")
    output, output_dram = store_area(s, lay, c.base, c.words)
    loaded, loaded_dram = store_area(s, lay, load_target, FLIGHT_WORDS)
    s.run([output, loaded])
    either_area(s, scratch, c.base, c.words, output_dram)
    either_area(s, scratch, load_target, FLIGHT_WORDS, loaded_dram)
    either_dram(s, scratch, store_target, FLIGHT_ROWS * FLIGHT_ROW_BYTES)

    restart(s)
    s.mark("abort with accumulations in flight")
    scratch = cut_short(s, plan.commands, counter="MAC_BUSY", minimum=64)
    s.mark("drained rows after the abort")
    output, output_dram = store_area(s, lay, c.base, c.words)
    s.run([output])
    either_area(s, scratch, c.base, c.words, output_dram)

    restart(s)
    s.mark("the contraction again after a reset")
    s.run(plan.commands + [lay.store(c)])
    s.errors = [plan.check(s.model)]
    return finish(s)


@case
def abort_rerun(seed):
    """Abort while a WS contraction streams, then the same contraction again with no
    reset between. Nothing of the aborted command may reach the new one."""
    s, lay, plan, c, _ = accumulate_setup("abort_rerun", seed)
    s.mark("abort with accumulations in flight")
    cut_short(s, plan.commands, counter="MAC_BUSY", minimum=64)
    s.mark("the contraction again after the abort")
    s.run(plan.commands + [lay.store(c)])
    s.errors = [plan.check(s.model)]
    return finish(s)


# Counters

COUNTERS = ("MAC_BUSY", "CONFLICT", "DMA_STALL")
HELD_A = 0x0000
HELD_B = 0x0010
HELD_OUT = 0x1000


def held_blocks(s, lay):
    """One A block in banks 0 to 15 and one B block in banks 16 to 31.

    Both blocks sit in bank row 0, where the hash leaves the bank bits as they are,
    so the two fetches of a contraction never meet on a bank.
    """
    source = lay.take_dram(32 * 16)
    s.place_bf16(source, fp.random_bf16(s.rng, (32 * 8,)))
    return fm.dma_load(source, HELD_A, 32 * 16)


def held_contract(steps, offset, row, drain):
    """OS contraction on the held blocks: four slots and steps / 4 products each, every
    step on the same two blocks, so each operand is fetched once. A walks its groups of
    four lanes by its route offset. Every tile ends in the last four steps, so the
    drains start only after both fetches are done."""
    return [
        fm.loop(0, 4, slot_inc=1, row_inc=4, drain_inc=64),
        fm.loop(1, steps // 4, pe_reduce=1, a_off_inc=4),
        fm.contract(mode=OS, drain=1, depth=2, a_addr=HELD_A, b_addr=HELD_B,
                    a_pattern=fm.ROW_MCAST, a_group=2, a_offset=offset, a_rows=1,
                    a_cols=fm.LANES, b_rows=1, b_cols=fm.LANES, out_lanes=fm.LANES, row=row,
                    drain_addr=drain, drain_pitch=16, r0=fm.umem_region(HELD_A, 16),
                    r1=fm.umem_region(HELD_B, 16), w0=fm.acc_region(row, 16),
                    w1=fm.umem_region(drain, 256)),
    ]


def counter_window(s, commands, clear):
    """Run commands up to a barrier interrupt, with CYCLES read before and after."""
    s.push(list(commands) + [fm.barrier(irq=True)])
    s.write("CTRL", CTRL_ENABLE | (CTRL_COUNTER_CLEAR if clear else 0))
    s.read("CYCLES_LO", 0, 0)
    first = len(s.model.contract_log)
    budget = s.kick()
    s.wait_irq(budget)
    s.read("CYCLES_LO", 0, 0)
    s.read("IRQ_STATUS", fm.IRQ_BARRIER, fm.IRQ_BARRIER)
    s.write("IRQ_STATUS", fm.IRQ_BARRIER)
    s.model.reg["IRQ_STATUS"] &= ~fm.IRQ_BARRIER
    s.read("ERR_CODE", 0)
    return sum(entry["compute_steps"] for entry in s.model.contract_log[first:])


def expect_counters(s, mac_busy, conflict=0, dma_stall=0):
    """Both halves of each counter. None leaves a counter unchecked."""
    for name, value in zip(COUNTERS, (mac_busy, conflict, dma_stall)):
        if value is None:
            continue
        s.read(name + "_LO", value)
        s.read(name + "_HI", 0)


@case
def counters_exact(seed):
    """Counter values that the specification fixes: MAC_BUSY of known command streams,
    no conflict on a conflict-free pattern, no DMA stall with operands resident, and
    nothing counted while idle or without a contraction."""
    s = resident_session("counters_exact", seed)
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x2000)
    out_source = lay.take_dram(512 * 16)
    s.place(out_source, s.random_bytes(512 * 16))
    outputs = fm.dma_load(out_source, HELD_OUT, 512 * 16)
    stationary, stationary_loads, stationary_out = stationary_stream(s, lay, 40, fp32=True)
    input_stationary, is_loads, is_stores = build_contraction(
        s, lay, (IS, "km", "nk", 24, 9, 40, 0, True), 64)
    copy_load, copy_store, _ = copy_job(s, lay, 3000, rows=2)
    start(s)
    s.mark("operands")
    s.run([held_blocks(s, lay), outputs] + stationary_loads + is_loads)

    # MAC_BUSY adds up over windows until a clear
    s.mark("held blocks, 256 steps")
    steps = counter_window(s, held_contract(256, 0, 0, HELD_OUT), clear=True)
    assert steps == 256
    expect_counters(s, steps)
    s.mark("held blocks, 400 more steps without a clear")
    more = counter_window(s, held_contract(400, 12, 16, HELD_OUT + 256), clear=False)
    assert more == 400
    expect_counters(s, steps + more)

    # Preload steps are not compute steps. The drains of a WS or IS stream meet its
    # own fetches, so CONFLICT is left open in these windows.
    s.mark("WS stream with preload")
    steps = counter_window(s, stationary.commands, clear=True)
    expect_counters(s, steps, conflict=None)

    s.mark("IS with preload")
    steps = counter_window(s, input_stationary.commands, clear=True)
    expect_counters(s, steps, conflict=None)

    s.mark("DMA only")
    counter_window(s, [copy_load, copy_store], clear=True)
    expect_counters(s, 0)

    s.mark("clear while idle")
    s.idle(50)
    s.write("CTRL", CTRL_ENABLE | CTRL_COUNTER_CLEAR)
    expect_counters(s, 0)
    s.read("CYCLES_HI", 0)
    s.read("CTRL", CTRL_ENABLE, 0x7)

    s.mark("results")
    stores = [fm.dma_store(lay.take_dram(512 * 16 + 64) + 32, HELD_OUT, 512 * 16),
              lay.store(stationary_out)] + is_stores
    s.run(stores)
    s.errors = [stationary.check(s.model), input_stationary.check(s.model)]
    return finish(s)


# DMA bursts that span rows

# Row patterns of the cases, as (title, row bytes, offset of the first row from a
# 1 KiB boundary, counts, DRAM strides). A stride equal to the row length makes the
# rows one run in DRAM, any other stride keeps one run per row.
MERGE_PATTERNS = (
    ("512-byte rows on a 1 KiB boundary", 512, 0, (8, 1, 1), (512, 0, 0)),
    ("512-byte rows 5 bytes past a boundary", 512, 5, (6, 1, 1), (512, 0, 0)),
    ("rows of whole beats", 96, 64, (12, 1, 1), (96, 0, 0)),
    ("100-byte rows that share beats", 100, 0, (40, 1, 1), (100, 0, 0)),
    ("7-byte rows, several in one beat, past 32 rows", 7, 3, (80, 1, 1), (7, 0, 0)),
    ("16-byte rows 8 bytes past a boundary, past 32 rows", 16, 8, (70, 1, 1), (16, 0, 0)),
    ("rows ending one byte short of a beat", 31, 1, (20, 1, 1), (31, 0, 0)),
    ("one run over two dimensions", 64, 16, (4, 3, 1), (64, 256, 0)),
    ("runs of four rows", 64, 16, (4, 3, 1), (64, 1000, 0)),
    ("one run over three dimensions", 40, 24, (3, 2, 2), (40, 120, 240)),
    ("a run across a 4 KiB boundary", 200, 0xC00 - 0x400 + 13, (12, 1, 1), (200, 0, 0)),
    ("strided rows, one run each", 300, 17, (6, 1, 1), (332, 0, 0)),
    ("strided rows one beat apart", 64, 0, (6, 1, 1), (96, 0, 0)),
    ("one long row", 3000, 9, (1, 1, 1), (0, 0, 0)),
    ("rows that overlap, the later one wins", 64, 8, (5, 1, 1), (48, 0, 0)),
    ("512-byte rows at a 1 KiB stride", 512, 0, (4, 1, 1), (1024, 0, 0)),
    ("512-byte rows at a 1 KiB stride, 5 bytes past a boundary", 512, 5, (4, 1, 1),
     (1024, 0, 0)),
)


def continues(pattern):
    """Whether any row of a pattern continues the row before it in DRAM."""
    _, row_bytes, _, counts, strides = pattern
    return (counts[0] > 1 and strides[0] == row_bytes) or (
        counts[1] > 1 and strides[1] == row_bytes + (counts[0] - 1) * strides[0])


def merge_extent(row_bytes, counts, strides):
    return row_bytes + sum((count - 1) * stride for count, stride in zip(counts, strides))


def dram_on_boundary(lay, length, offset):
    """DRAM for a pattern: a 4 KiB boundary, then offset bytes."""
    address = lay.take_dram(length + offset + 8192)
    return ((address + 4095) & ~4095) + offset


def row_transfers(s, lay, row_bytes, rows, source_offset=0):
    """A load of rows that follow each other in DRAM, from source_offset bytes past a
    4 KiB boundary, and a store of the same rows to a boundary. Returns the source,
    the target, the load and the store."""
    length = rows * row_bytes
    words = lay.take_umem(length // 16)
    source = dram_on_boundary(lay, length, source_offset)
    s.place(source, s.random_bytes(length))
    shape = dict(counts=(rows, 1, 1), umem_strides=(row_bytes // 16, 0, 0),
                 dram_strides=(row_bytes, 0, 0))
    load = fm.dma_load(source, words, row_bytes, **shape)
    target = dram_on_boundary(lay, length, 0)
    prefill(s, target, length)
    store = fm.dma_store(target, words, row_bytes, **shape)
    return source, target, load, store


def merge_commands(s, lay, pattern):
    """A load of a row pattern from DRAM, a store of the same pattern back, and a plain
    store of the loaded words, which shows the load on its own."""
    _, row_bytes, offset, counts, strides = pattern
    row_words = fp.ceil_div(row_bytes, 16)
    extent = merge_extent(row_bytes, counts, strides)
    source = dram_on_boundary(lay, extent, offset)
    s.place(source, s.random_bytes(extent))
    rows = counts[0] * counts[1] * counts[2]
    words = lay.take_umem(rows * row_words + 4)
    umem_strides = (row_words, row_words * counts[0], row_words * counts[0] * counts[1])
    shape = dict(counts=counts, umem_strides=umem_strides, dram_strides=strides)
    load = fm.dma_load(source, words, row_bytes, **shape)
    target = dram_on_boundary(lay, extent, offset + 1024)
    prefill(s, target, extent)
    store = fm.dma_store(target, words, row_bytes, **shape)
    plain = lay.take_dram(rows * row_words * 16 + 256) + 64
    prefill(s, plain, rows * row_words * 16)
    check = fm.dma_store(plain, words, rows * row_words * 16)
    return [load, store, check]


def adjacent_commands(s, lay):
    """Two loads of DRAM rows that follow each other across the two commands, and two
    stores that write them back the same way. Rows of two commands never share a burst."""
    row_bytes, rows = 100, 6
    length = row_bytes * rows
    source = dram_on_boundary(lay, 2 * length, 44)
    s.place(source, s.random_bytes(2 * length))
    target = dram_on_boundary(lay, 2 * length, 44)
    prefill(s, target, 2 * length)
    words = fp.ceil_div(row_bytes, 16)
    commands = []
    for half in range(2):
        base = lay.take_umem(rows * words)
        shape = dict(counts=(rows, 1, 1), umem_strides=(words, 0, 0),
                     dram_strides=(row_bytes, 0, 0))
        commands.append(fm.dma_load(source + half * length, base, row_bytes, **shape))
        commands.append(fm.dma_store(target + half * length, base, row_bytes, **shape))
    return commands


def merge_case(name, seed, exact, patterns=MERGE_PATTERNS, adjacent=True):
    s = fw.WatchSession(name, seed)
    s.exact_bursts = exact
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0100)
    commands = adjacent_commands(s, lay) if adjacent else []
    for pattern in patterns:
        commands += merge_commands(s, lay, pattern)
    four_engine_layout(lay)
    s.watch(commands)
    start(s)
    s.mark("DMA rows that continue each other")
    s.run(commands)
    return finish(s)


@case
def dma_merge(seed):
    """Loads and stores of contiguous, strided and overlapping rows at every alignment of
    start and end, byte-exact, with the rules that every burst keeps."""
    return merge_case("dma_merge", seed, exact=False)


@case
def dma_merge_bursts(seed):
    """The same transfers as dma_merge, every burst exactly as the specification cuts it."""
    return merge_case("dma_merge_bursts", seed, exact=True)


@case
def dma_strided_bursts(seed):
    """The transfers of dma_merge whose rows never continue each other, every burst
    exactly as the specification cuts it: one run a row, cut at the boundaries."""
    return merge_case("dma_strided_bursts", seed, exact=True,
                      patterns=[p for p in MERGE_PATTERNS if not continues(p)], adjacent=False)


@case
def dma_merge_slverr(seed):
    """SLVERR in the middle of a write burst and of a read burst that span rows."""
    s = fw.WatchSession("dma_merge_slverr", seed)
    s.exact_bursts = False
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0100)

    # Sixteen 128-byte rows from a 1 KiB boundary, two write bursts of eight rows each.
    # The error hits row 5 alone, inside the first burst.
    row_bytes, rows = 128, 16
    _, target, load, store = row_transfers(s, lay, row_bytes, rows)
    # The reload reads the store's DRAM, so it waits for the store and never issues
    reload = fm.dma_load(target, lay.take_umem(rows * row_bytes // 16), rows * row_bytes)
    s.errinj(target + 5 * row_bytes + 40, target + 5 * row_bytes + 60, 2, "W")
    start(s, fm.IRQ_ERROR | fm.IRQ_BARRIER)
    s.run([load])
    s.mark("SLVERR inside a write burst of eight rows")
    s.watch([load, store])
    s.push([store, reload])
    store_index = s.head - 2
    s.kick()
    assert s.model.reg["ERR_INDEX"] == store_index
    wait_stop(s)
    s.errclr()
    s.reset()

    # Thirty-two 64-byte rows 32 bytes past a 512-byte boundary: read bursts of eight
    # and of sixteen rows. The error hits row 11, inside the second burst.
    row_bytes, rows = 64, 32
    source, _, load, store = row_transfers(s, lay, row_bytes, rows, source_offset=32)
    s.errinj(source + 11 * row_bytes + 8, source + 11 * row_bytes + 8, 2, "R")
    start(s, fm.IRQ_ERROR, tail=s.head)
    s.mark("SLVERR inside a read burst of sixteen rows")
    s.watch([load])
    s.push([load, store])
    load_index = s.head - 2
    s.kick()
    assert s.model.reg["ERR_INDEX"] == load_index
    wait_stop(s)
    s.errclr()
    four_engine_layout(lay)
    s.end()
    return s


@case
def dma_merge_abort(seed):
    """Abort with merged read and write bursts outstanding, then a clean run."""
    s = fw.WatchSession("dma_merge_abort", seed)
    s.exact_bursts = False
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0100)
    load_target, load_background = area(s, lay, FLIGHT_WORDS)
    store_source, store_data = area(s, lay, FLIGHT_WORDS)

    # The rows of each command are contiguous in DRAM, and the store starts 5 bytes
    # past a boundary, so that every one of its bursts holds a beat shared by two rows
    row = s.random_bytes(FLIGHT_ROW_BYTES)
    source = dram_on_boundary(lay, FLIGHT_ROWS * FLIGHT_ROW_BYTES, 0)
    for number in range(FLIGHT_ROWS):
        s.place(source + number * FLIGHT_ROW_BYTES, row)
    store_target = dram_on_boundary(lay, FLIGHT_ROWS * FLIGHT_ROW_BYTES, 5)
    prefill(s, store_target, FLIGHT_ROWS * FLIGHT_ROW_BYTES)
    shape = dict(counts=(FLIGHT_ROWS, 1, 1), umem_strides=(0, 0, 0),
                 dram_strides=(FLIGHT_ROW_BYTES, 0, 0))
    load = fm.dma_load(source, load_target, FLIGHT_ROW_BYTES, **shape)
    store = fm.dma_store(store_target, store_source, FLIGHT_ROW_BYTES, **shape)
    check_store, check_dram = store_area(s, lay, load_target, FLIGHT_WORDS)
    start(s, fm.IRQ_BARRIER | fm.IRQ_ABORT_DONE)
    s.mark("operands")
    s.run([load_background, store_data])

    s.mark("abort with merged bursts in flight")
    scratch = cut_short(s, [load, store], reads=4, writes=4)
    s.mark("run after abort")
    s.run([check_store])
    either_area(s, scratch, load_target, FLIGHT_WORDS, check_dram)
    either_dram(s, scratch, store_target, FLIGHT_ROWS * FLIGHT_ROW_BYTES)

    copy_load, copy_store, _ = copy_job(s, lay, 700, rows=3)
    four_engine_layout(lay)
    s.run([copy_load, copy_store])
    return finish(s)


@case
def dma_merge_two_errors(seed):
    """A load of contiguous rows with SLVERR in its first read burst and DECERR in a
    later one. The memory returns the oldest burst last, so the DECERR arrives first,
    and the error record still holds the response of the first failing burst in issue
    order."""
    s = fw.WatchSession("dma_merge_two_errors", seed)
    s.exact_bursts = False
    s.meta["ooo"] = 2
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0100)
    row_bytes, rows = 64, 64
    source, _, load, store = row_transfers(s, lay, row_bytes, rows)
    # The landing buffer lets only a few bursts out at a time, so the DECERR sits in
    # the burst after the first one, rows 8 to 15 when rows are joined
    s.errinj(source + 20, source + 30, 2, "R")
    s.errinj(source + 12 * row_bytes + 16, source + 12 * row_bytes + 20, 3, "R")
    s.first_read_error = 3
    start(s, fm.IRQ_ERROR)
    s.mark("SLVERR in the first read burst, DECERR in a later one")
    s.push([load, store])
    load_index = s.head - 2
    s.kick()
    assert s.model.reg["ERR_CODE"] == fm.ERR_SLVERR
    assert s.model.reg["ERR_INDEX"] == load_index
    wait_stop(s)
    s.errclr()
    four_engine_layout(lay)
    s.end()
    return s
