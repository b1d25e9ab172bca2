"""Cases placed on a chosen cycle: aborts against error responses, tiles that update one
accumulation row close together, and short resets amid traffic. All of them keep to the
lanes and unified memory of the four-engine build."""

import fnp_model as fm
import fnp_plan as fp
from cases import CTRL_ENABLE, OS, build_contraction, case, copy_job, finish, prefill, start
from fnp_case import Session
from signoff_cases import area, completed, either_area, either_dram, four_engine_layout

AXI_SLVERR = 2
AXI_DECERR = 3

# Lanes of the four-engine build. A contraction that uses only these gives the same
# results in every build.
FOUR_LANES = 16
FULL_BLOCK_WORDS = 16

# Aborts against error responses

READ_LATENCY = 40
WRITE_LATENCY = 10
ERROR_SWEEP = tuple(range(11))
SHORT_SWEEP = (0, 1, 2)
LATE_CYCLES = 300
LOAD_BYTES = 1024
STORE_BYTES = 2048
ERROR_BEAT = 5


def error_session(name, seed):
    s = Session(name, seed, latency=READ_LATENCY, backpressure=0)
    s.meta["ooo"] = 0
    s.meta["write_latency"] = WRITE_LATENCY
    return s


def aligned_dram(lay, length, boundary):
    address = lay.take_dram(length + boundary)
    return (address + boundary - 1) & ~(boundary - 1)


def load_with_error(s, lay):
    """A 1 KiB load from a 512-byte boundary, so two read bursts of 16 beats, and the
    range of beat 5 of the second burst."""
    source = aligned_dram(lay, LOAD_BYTES, 512)
    s.place(source, s.random_bytes(LOAD_BYTES))
    target, background = area(s, lay, LOAD_BYTES // 16)
    beat = source + 512 + ERROR_BEAT * 32
    return background, target, fm.dma_load(source, target, LOAD_BYTES), (beat, beat + 31)


def store_with_error(s, lay):
    """A 2 KiB store to a 1 KiB boundary, so two write bursts of 32 beats, and the range
    of the second burst."""
    source, data = area(s, lay, STORE_BYTES // 16)
    target = aligned_dram(lay, STORE_BYTES + 2048, 1024) + 1024
    prefill(s, target, STORE_BYTES)
    store = fm.dma_store(target, source, STORE_BYTES)
    return data, target, store, (target + 1024, target + STORE_BYTES - 1)


def start_aligned(s, irq_enable):
    """Enable the ring at the next index that starts a fetch burst of four commands."""
    start(s, irq_enable, tail=(s.head + 3) & ~3)


def expect_error_and_abort(s, code, index):
    """After ABORT_DONE the error record holds the response, as does STATUS.STOPPED, and
    clearing CTRL returns the block to idle."""
    stop_bits = fm.STATUS_ABORT_DONE | fm.STATUS_ABORTING | fm.STATUS_STOPPED
    s.poll("STATUS", fm.STATUS_ABORT_DONE, fm.STATUS_ABORT_DONE, 2100)
    s.read("ERR_CODE", code)
    s.read("ERR_INDEX", index)
    s.read("IRQ_STATUS", fm.IRQ_ERROR | fm.IRQ_ABORT_DONE, fm.IRQ_ERROR | fm.IRQ_ABORT_DONE)
    s.read("STATUS", fm.STATUS_ABORT_DONE | fm.STATUS_STOPPED, stop_bits)
    s.write("CTRL", 0)
    s.read("STATUS", fm.STATUS_IDLE, stop_bits | fm.STATUS_IDLE)
    s.model.reg["CTRL"] = 0


def dma_error_run(s, command, hold, response, offset):
    """One DMA command and a barrier from a reset, an error response held at the port,
    and the abort written offset cycles after the response is accepted."""
    s.reset()
    s.errclr()
    s.errhold(hold[0], hold[1], response, "W" if command[0] & 0xF == fm.OP_DMA_STORE else "R")
    start_aligned(s, fm.IRQ_ERROR | fm.IRQ_ABORT_DONE)
    batch = [command, fm.barrier(irq=True)]
    expected = completed(s, batch)
    s.kick_unfinished(batch)
    s.forget_writes(command)
    s.abort_at(offset)
    expect_error_and_abort(s, expected.reg["ERR_CODE"], expected.reg["ERR_INDEX"])


def fetch_error_run(s, offset, first):
    """Four commands in one fetch burst from reset, the first beat of the third command
    answered SLVERR and held, and the abort written offset cycles after it is accepted.
    The record names the first command of the burst."""
    if not first:
        s.reset()
    s.errclr()
    start_aligned(s, fm.IRQ_ERROR | fm.IRQ_ABORT_DONE)
    third = s.ring_base + 64 * ((s.head + 2) % s.ring_size)
    s.errhold(third, third + 31, AXI_SLVERR, "R")
    burst_index = s.head
    s.kick_unfinished([fm.nop(), fm.nop(), fm.nop(), fm.barrier(irq=True)])
    s.abort_at(offset)
    expect_error_and_abort(s, fm.ERR_FETCH_SLVERR, burst_index)


def load_sweep(s, lay, offsets):
    background, _, load, hold = load_with_error(s, lay)
    four_engine_layout(lay)
    s.errclr()
    start(s, fm.IRQ_BARRIER, tail=s.head)
    s.run([background])
    for offset in offsets:
        s.mark("load SLVERR, abort %d cycles after it" % offset)
        dma_error_run(s, load, hold, AXI_SLVERR, offset)
    return s


def store_sweep(s, lay, offsets):
    data, _, store, hold = store_with_error(s, lay)
    four_engine_layout(lay)
    s.errclr()
    start(s, fm.IRQ_BARRIER, tail=s.head)
    s.run([data])
    for offset in offsets:
        s.mark("store DECERR, abort %d cycles after it" % offset)
        dma_error_run(s, store, hold, AXI_DECERR, offset)
    return s


def fetch_sweep(s, offsets, first):
    for number, offset in enumerate(offsets):
        s.mark("fetch SLVERR, abort %d cycles after it" % offset)
        fetch_error_run(s, offset, first and number == 0)
    return s


@case
def abort_error_load(seed):
    """Abort written 0 to 10 cycles after a read beat answers SLVERR, each from a reset.
    The error must be recorded every time."""
    s = error_session("abort_error_load", seed)
    load_sweep(s, fp.Layout(s, 0x0100_0000, umem_base=0x0100), ERROR_SWEEP)
    s.end()
    return s


@case
def abort_error_store(seed):
    """Abort written 0 to 10 cycles after a write response answers DECERR, each from a
    reset. The error must be recorded every time."""
    s = error_session("abort_error_store", seed)
    store_sweep(s, fp.Layout(s, 0x0100_0000, umem_base=0x0100), ERROR_SWEEP)
    s.end()
    return s


@case
def abort_error_fetch(seed):
    """Abort written 0 to 10 cycles after a command fetch beat answers SLVERR, each from a
    reset. The error must be recorded every time."""
    s = error_session("abort_error_fetch", seed)
    fetch_sweep(s, ERROR_SWEEP, first=True)
    s.end()
    return s


@case
def abort_error_short(seed):
    """The load, store and fetch errors with the abort 0, 1 and 2 cycles after them."""
    s = error_session("abort_error_short", seed)
    fetch_sweep(s, SHORT_SWEEP, first=True)
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0100)
    s.reset()
    load_sweep(s, lay, SHORT_SWEEP)
    s.reset()
    store_sweep(s, lay, SHORT_SWEEP)
    s.end()
    return s


def recover_late(s):
    """What the specification fixes when an error response comes after the abort: the
    abort completes, and clearing CTRL returns the block to idle. The error may or may
    not be recorded, so the record, STOPPED and the ERROR interrupt are left open."""
    s.poll("STATUS", fm.STATUS_ABORT_DONE, fm.STATUS_ABORT_DONE, 2100)
    s.read("STATUS", fm.STATUS_ABORT_DONE, fm.STATUS_ABORT_DONE | fm.STATUS_ABORTING)
    s.read("IRQ_STATUS", fm.IRQ_ABORT_DONE, fm.IRQ_ABORT_DONE)
    s.write("CTRL", 0)
    s.read("STATUS", fm.STATUS_IDLE,
           fm.STATUS_IDLE | fm.STATUS_STOPPED | fm.STATUS_ABORTING | fm.STATUS_ABORT_DONE)
    s.write("IRQ_STATUS", 0xF)
    s.read("IRQ_STATUS", 0)
    s.model.reg.update(CTRL=0, IRQ_STATUS=0)


def run_unchecked(s, commands):
    """Run commands to a barrier without reading ERR_CODE, which a late error may hold."""
    s.run(commands, check=False)
    s.read("BARRIER_INDEX")
    s.read("BARRIER_COUNT")


@case
def abort_error_late(seed):
    """Abort first, and the SLVERR of a load or the DECERR of a store arrives 300 cycles
    later. Nothing of the cut command may land after the abort, the error beat's data
    least of all, and the block runs on afterwards."""
    s = error_session("abort_error_late", seed)
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0100)
    background, target, load, load_hold = load_with_error(s, lay)
    data, store_target, store, store_hold = store_with_error(s, lay)
    check_copy_load, check_copy_store, _ = copy_job(s, lay, 700, rows=2)
    four_engine_layout(lay)
    start(s, fm.IRQ_BARRIER)
    s.run([background, data])

    s.mark("abort, then a load SLVERR %d cycles later" % LATE_CYCLES)
    s.errclr()
    s.write("CTRL", 0)
    s.model.reg["CTRL"] = 0
    start_aligned(s, fm.IRQ_BARRIER | fm.IRQ_ABORT_DONE)
    batch = [load, fm.barrier(irq=True)]
    scratch = completed(s, batch)
    s.errhold(load_hold[0], load_hold[1], AXI_SLVERR, "R")
    s.kick_unfinished(batch)
    s.forget_writes(load)
    s.abort_at(-LATE_CYCLES)
    recover_late(s)
    s.errclr()
    check_load, check_dram = store_area_at(s, lay, target, LOAD_BYTES // 16)
    s.ring_setup(tail=s.head)
    s.enable()
    run_unchecked(s, [check_load])
    either_area(s, scratch, target, LOAD_BYTES // 16, check_dram)

    s.mark("abort, then a store DECERR %d cycles later" % LATE_CYCLES)
    s.reset()
    start_aligned(s, fm.IRQ_BARRIER | fm.IRQ_ABORT_DONE)
    batch = [store, fm.barrier(irq=True)]
    scratch = completed(s, batch)
    s.errhold(store_hold[0], store_hold[1], AXI_DECERR, "W")
    s.kick_unfinished(batch)
    s.forget_writes(store)
    s.abort_at(-LATE_CYCLES)
    recover_late(s)
    s.errclr()
    either_dram(s, scratch, store_target, STORE_BYTES)

    s.mark("run after the aborts")
    s.ring_setup(tail=s.head)
    s.enable()
    run_unchecked(s, [check_copy_load, check_copy_store])
    s.end()
    return s


def store_area_at(s, lay, base, words):
    dram = lay.take_dram(words * 16 + 256) + 64
    prefill(s, dram, words * 16)
    return fm.dma_store(dram, base, words * 16), dram


# Updates of one accumulation row by tiles close together

ROW_BASE = 100
FP32_PITCH = FOUR_LANES // 4

# Loop levels of each variant, level 0 first, as (trip, row increment, slot increment,
# PE_REDUCE). A level of one-step tiles puts the tile ends of a row on consecutive
# steps. Tiles of two steps put them two steps apart, and a level of 8 rows puts the
# tile of other rows between them.
ROW_ORDER_BASE = ("rows 3 apart, next step, same slot", ((2, 3, 0, 0),))
ROW_ORDER_VARIANTS = (
    ("rows 2 apart, next step, same slot", ((2, 2, 0, 0),)),
    ("rows 3 apart, next step, next slot", ((2, 3, 1, 0),)),
    ("rows 2 apart, next step, next slot", ((2, 2, 1, 0),)),
    ("rows 3 apart, two steps on, same slot", ((2, 0, 0, 1), (2, 3, 0, 0))),
    ("rows 2 apart, two steps on, same slot", ((2, 0, 0, 1), (2, 2, 0, 0))),
    ("rows 3 apart, two steps on, next slot", ((2, 0, 0, 1), (2, 3, 1, 0))),
    ("rows 2 apart, two steps on, next slot", ((2, 0, 0, 1), (2, 2, 1, 0))),
    ("rows 3 apart, another tile between, same slot", ((2, 8, 1, 0), (2, 3, 0, 0))),
    ("rows 2 apart, another tile between, same slot", ((2, 8, 1, 0), (2, 2, 0, 0))),
    ("rows 3 apart, another tile between, next slot", ((2, 8, 0, 0), (2, 3, 1, 0))),
    ("rows 2 apart, another tile between, next slot", ((2, 8, 0, 0), (2, 2, 1, 0))),
)


def operand_blocks(s, lay, count):
    """count full-size blocks of random BF16 values, one after the other."""
    values = fp.random_bf16(s.rng, (count * FULL_BLOCK_WORDS * 8,))
    source = lay.take_dram(values.size * 2)
    s.place_bf16(source, values)
    base = lay.take_umem(count * FULL_BLOCK_WORDS)
    return base, fm.dma_load(source, base, values.size * 2)


def four_lane_contract(a_base, b_base, blocks, row, rows, depth, **fields):
    """OS CONTRACT on lanes 0 to 15 with identity routes, every one of them present."""
    return fm.contract(mode=OS, depth=depth, a_addr=a_base, b_addr=b_base, a_rows=1,
                       a_cols=FOUR_LANES, b_rows=1, b_cols=FOUR_LANES, out_lanes=FOUR_LANES,
                       row=row, r0=fm.umem_region(a_base, blocks * FULL_BLOCK_WORDS),
                       r1=fm.umem_region(b_base, blocks * FULL_BLOCK_WORDS),
                       w0=fm.acc_region(row, rows), **fields)


def rows_touched(levels):
    """Rows from ROW_BASE up that a variant updates, in whole tiles of four."""
    last = sum((trip - 1) * row_inc for trip, row_inc, _, _ in levels) + 3
    return 4 * (last // 4 + 1)


def row_order_commands(levels, a_base, b_base, drain_base):
    """Overwrite the rows with known values, then accumulate onto them tile by tile,
    every tile drained in FP32."""
    rows = rows_touched(levels)
    blocks = rows // 4
    commands = [
        fm.loop(0, blocks, row_inc=4, a_inc=FULL_BLOCK_WORDS, b_inc=FULL_BLOCK_WORDS),
        four_lane_contract(a_base, b_base, blocks, ROW_BASE, rows, 1),
    ]
    block_inc = 1
    for level, (trip, row_inc, slot_inc, pe_reduce) in enumerate(levels):
        commands.append(fm.loop(level, trip, pe_reduce=pe_reduce,
                                a_inc=block_inc * FULL_BLOCK_WORDS,
                                b_inc=block_inc * FULL_BLOCK_WORDS, row_inc=row_inc,
                                slot_inc=slot_inc, drain_inc=row_inc * FP32_PITCH))
        block_inc *= trip
    commands.append(four_lane_contract(
        a_base, b_base, block_inc, ROW_BASE, rows, len(levels), accumulate=1, drain=1,
        drain_fmt=fm.FMT_FP32, drain_addr=drain_base, drain_pitch=FP32_PITCH,
        w1=fm.umem_region(drain_base, rows * FP32_PITCH)))
    return commands


def row_order_case(name, seed, variants):
    s = Session(name, seed)
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x0100)
    blocks = max(rows_touched(levels) // 4 for _, levels in variants)
    a_base, a_load = operand_blocks(s, lay, blocks)
    b_base, b_load = operand_blocks(s, lay, blocks)
    jobs = []
    for title, levels in variants:
        words = rows_touched(levels) * FP32_PITCH
        drain_base, drain_load = area(s, lay, words)
        store, _ = store_area_at(s, lay, drain_base, words)
        jobs.append((title, row_order_commands(levels, a_base, b_base, drain_base), drain_load,
                     store))
    four_engine_layout(lay)
    start(s)
    s.mark("operands")
    s.run([a_load, b_load] + [job[2] for job in jobs])
    for title, commands, _, store in jobs:
        s.mark(title)
        s.run(commands + [store])
    return finish(s)


@case
def acc_row_order(seed):
    """Two one-step OS tiles in one slot accumulate onto rows 100 to 103 and 103 to 106,
    so row 103 is updated by consecutive steps. Every drained row must be the sum taken
    in step order."""
    return row_order_case("acc_row_order", seed, [ROW_ORDER_BASE])


@case
def acc_row_order_variants(seed):
    """Tile ends one or two steps apart, or with another tile between, whose rows are 2
    or 3 apart, in one slot or two."""
    return row_order_case("acc_row_order_variants", seed, ROW_ORDER_VARIANTS)


# Short resets amid traffic

HELD_A = 0x0000
HELD_B = HELD_A + FULL_BLOCK_WORDS
LONG_STEPS = 1600
LONG_ROW = 0
LONG_DRAIN = 0x0040
BF16_PITCH = FOUR_LANES // 8
PROGRAM_WORDS = 0x0100
PROGRAM_ROWS = (64, 128)
RESET_ONE_OFFSETS = (0, 1, 2, 3, 5, 8, 12, 17, 23, 30, 36, 39)
RESET_LENGTH_RUNS = tuple((cycles, offset) for cycles in (2, 3, 4) for offset in (0, 9, 21, 39))
RESET_PAIR_RUNS = ((1, 0), (1, 17))
REGISTERS = ("STATUS", "ID", "VERSION", "CTRL", "IRQ_STATUS", "IRQ_ENABLE", "PREC",
             "RING_BASE_LO", "RING_BASE_HI", "RING_SIZE", "RING_HEAD", "RING_TAIL", "ERR_CODE",
             "ERR_INDEX", "ERR_NEXT", "NAN_INDEX", "BARRIER_INDEX", "BARRIER_COUNT")
COUNTERS = ("MAC_BUSY", "CONFLICT", "DMA_STALL")


def long_contract():
    """OS contraction of 1,600 steps on two held blocks: four slots of four-step tiles,
    100 times over the same 16 rows, so drains are written back all the time."""
    return [
        fm.loop(0, 4, slot_inc=1, row_inc=4, drain_inc=4 * BF16_PITCH),
        fm.loop(1, 4, pe_reduce=1, a_off_inc=4),
        fm.loop(2, LONG_STEPS // 16),
        fm.contract(mode=OS, drain=1, depth=3, a_addr=HELD_A, b_addr=HELD_B,
                    a_pattern=fm.ROW_MCAST, a_group=2, a_rows=1, a_cols=FOUR_LANES, b_rows=1,
                    b_cols=FOUR_LANES, out_lanes=FOUR_LANES, row=LONG_ROW, drain_addr=LONG_DRAIN,
                    drain_pitch=BF16_PITCH, r0=fm.umem_region(HELD_A, FULL_BLOCK_WORDS),
                    r1=fm.umem_region(HELD_B, FULL_BLOCK_WORDS), w0=fm.acc_region(LONG_ROW, 16),
                    w1=fm.umem_region(LONG_DRAIN, 16 * BF16_PITCH)),
    ]


def read_registers(s):
    """Every register of the table, STATUS first, as the model holds them."""
    for name in REGISTERS:
        s.read(name)
    s.read("CYCLES_LO", 0, 0)
    s.read("CYCLES_HI", 0)
    for name in COUNTERS:
        s.read(name + "_LO", 0)
        s.read(name + "_HI", 0)


def first_command(s):
    """RING_HEAD and ENABLE at the reset values of the ring: the barrier at DRAM 0."""
    s.write("RING_HEAD", 1)
    s.write("CTRL", CTRL_ENABLE)
    s.write("IRQ_ENABLE", fm.IRQ_BARRIER)
    s.model.reg.update(RING_HEAD=1, CTRL=CTRL_ENABLE, IRQ_ENABLE=fm.IRQ_BARRIER)
    s.model.run_ring()
    s.wait_irq(3000)
    s.read("BARRIER_INDEX")
    s.read("RING_TAIL")
    s.write("IRQ_STATUS", fm.IRQ_BARRIER)
    s.write("CTRL", 0)
    s.model.reg.update(IRQ_STATUS=0, CTRL=0)


def contraction_program(s, lay):
    """Two OS contractions of random shapes within 16 x 16 outputs, and their stores."""
    lay.umem = PROGRAM_WORDS
    loads, work, stores, plans = [], [], [], []
    for row0 in PROGRAM_ROWS:
        m, n, k = (int(value) for value in s.rng.integers(1, (17, 17, 41)))
        fp32 = bool(s.rng.integers(0, 2))
        plan, load, store = build_contraction(s, lay, (OS, "km", "kn", m, n, k, 0, fp32), row0)
        loads += load
        work += plan.commands
        stores += store
        plans.append(plan)
    four_engine_layout(lay)
    s.ring_setup(tail=s.head)
    s.enable()
    s.run(loads + work + stores)
    return [plan.check(s.model) for plan in plans]


def reset_run(s, lay, number, cycles, offset):
    s.mark("%d-cycle reset %d cycles after MAC_BUSY grew" % (cycles, offset + 1))
    lay.umem = PROGRAM_WORDS
    copy_load, copy_store, _ = copy_job(s, lay, 4096)
    batch = [copy_load, copy_store] + long_contract()
    s.write("CTRL", 0)
    s.model.reg["CTRL"] = 0
    start(s, fm.IRQ_BARRIER, tail=s.head)
    s.kick_unfinished(batch)
    for words in (copy_load, copy_store, batch[-1]):
        s.forget_writes(words)
    s.reset_when("MAC_BUSY", 1, offset, cycles)

    # Registers first in one run, the first command first in the next
    if number % 2 == 0:
        read_registers(s)
        first_command(s)
    else:
        first_command(s)
        read_registers(s)
    return contraction_program(s, lay)


def reset_case(name, seed, runs):
    s = Session(name, seed, latency=64, backpressure=10)
    lay = fp.Layout(s, 0x0100_0000, umem_base=PROGRAM_WORDS)
    held = lay.take_dram(2 * FULL_BLOCK_WORDS * 16)
    s.place_bf16(held, fp.random_bf16(s.rng, (2 * FULL_BLOCK_WORDS * 8,)))
    s.place(0, fm.command_bytes(fm.barrier(irq=True)))
    start(s)
    s.mark("held blocks")
    s.run([fm.dma_load(held, HELD_A, 2 * FULL_BLOCK_WORDS * 16)])
    s.errors = []
    for number, (cycles, offset) in enumerate(runs):
        s.errors += reset_run(s, lay, number, cycles, offset)
    return finish(s)


@case
def reset_short(seed):
    """One-cycle resets 1 to 40 cycles after MAC_BUSY is seen growing, during a long OS
    contraction and a DMA copy. Each must leave the block idle at its reset values, take
    an access and a command at once, and run random contractions exactly."""
    return reset_case("reset_short", seed, [(1, offset) for offset in RESET_ONE_OFFSETS])


@case
def reset_short_lengths(seed):
    """The same with resets of 2, 3 and 4 cycles."""
    return reset_case("reset_short_lengths", seed, RESET_LENGTH_RUNS)


@case
def reset_short_pair(seed):
    """Two one-cycle resets, at 1 and 18 cycles after MAC_BUSY grows."""
    return reset_case("reset_short_pair", seed, RESET_PAIR_RUNS)
