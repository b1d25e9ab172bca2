"""Planning model of the engine tiling. Its figures are computed, not measured."""

import argparse
import functools
import math
import sys

# Machine
ENGINES = 32
PE_DIM = 4
MACS = ENGINES * PE_DIM * PE_DIM
LANES = ENGINES * PE_DIM
SLOTS = 4
HOLD_ENTRIES = 4
BLOCK_VALUES = 128
BLOCK_WORDS = 16
BLOCK_ROWS_MAX = 16
WORD_VALUES = 8              # BF16, the drain format of every step of the layer
BANK_WORDS = 32
ADDRESS_WORDS = 1 << 16

# Latencies of the package (fnp_pkg) that the planned hardware keeps
MAC_LATENCY = 4
FADD_LATENCY = 3
DNET_LATENCY = 4
UMEM_READ_LATENCY = 6
CE_OS_DRAIN_DELAY = MAC_LATENCY + 1
CE_CHAIN_LATENCY = PE_DIM * MAC_LATENCY + 1
RNET_LATENCY = 1 + (int(math.log2(LANES)) + 1) * FADD_LATENCY

# Assumptions of this model, not RTL figures
FETCH_LATENCY = 250          # first command fetch of a window, the DRAM latency of the perf test
DECODE_TO_EXPAND = 4         # decode, scoreboard issue and the loop expander's first step
FIRST_BLOCK_WAIT = 3         # worst bank load of a 16-word block is 4 words (bank map), so 3 more
ACC_LATENCY = 10             # input register, read, FP32 add, write and drain conversion in the accumulation memory
WRITEBACK_LATENCY = 4        # writeback buffer to a landed unified-memory write
WINDOW_TAIL = 10             # barrier retirement, interrupt and the first counter read
MODE_EXIT = (PE_DIM - 1) * MAC_LATENCY  # PE row 3 of the last WS or IS step is busy this long
MODE_ENTRY = MAC_LATENCY - 1            # the last OS operation leaves the MAC before WS or IS
PRELOAD_STEPS = PE_DIM       # one PE row (WS) or column (IS) of one slot a step
DRAIN_ROWS_PER_TILE = SLOTS * PE_DIM
FULL_RATE_WORDS = 2 * BLOCK_WORDS  # both fetch ports taking a block every cycle
WB_ENTRIES = 64              # writeback buffer, one credit a drained row
CONFLICT_STALL = 0.0         # bank-conflict stall fraction at the full fetch rate


def ceil_div(x, y):
    return -(-x // y)


def log2(x):
    return x.bit_length() - 1


LANE_BITS = log2(LANES)


def grids():
    """Every (rows, columns, K split) of engines with a product of ENGINES."""
    bits = log2(ENGINES)
    for r in range(bits + 1):
        for c in range(bits + 1 - r):
            yield 1 << r, 1 << c, 1 << (bits - r - c)


def operand_fits(layout_k_last, outer, k_per_step):
    """One held block must give `outer` values of the output dimension at `k_per_step` k.

    A K-last operand is read as R rows of the output dimension and transposed, so at most
    16 rows. An M-last (or N-last) operand is read as up to 16 rows of k.
    """
    if outer * k_per_step > BLOCK_VALUES:
        return False
    if layout_k_last:
        return outer <= BLOCK_ROWS_MAX
    return k_per_step <= BLOCK_ROWS_MAX


def segment_ok(lanes, segments, extent):
    """A drained segment must be whole words when a row has several, or when the drained
    dimension spans several blocks, because a half word would be written over its neighbour.
    With several segments that holds for the output lanes of the last block as well."""
    if segments > 1:
        return lanes % WORD_VALUES == 0 and (extent % lanes) % WORD_VALUES == 0
    return lanes % WORD_VALUES == 0 or extent <= lanes


# Routes
#
# A lane index is a list of LANE_BITS bits. Output lane o of an operand is (lane in the
# engine, 2 bits) then the engine index, whose bits hold the fields er, ec and ek in some
# order. A source bit is ("o", position) when it copies a bit of o and ("c", None) when the
# route offset supplies it. A butterfly stage of stride 2^k decides source bit k from the
# lane it sits on, whose bits k and up are still those of o, so a route is conflict-free
# when every copied source bit k comes from an output bit at position k or higher.

ENGINE_FIELD_ORDERS = (("er", "ec", "ek"), ("er", "ek", "ec"), ("ec", "er", "ek"),
                       ("ec", "ek", "er"), ("ek", "er", "ec"), ("ek", "ec", "er"))


def engine_positions(order, sizes):
    """Output-lane bit positions of each engine field, low field first."""
    positions, at = {}, 2
    for name in order:
        positions[name] = list(range(at, at + log2(sizes[name])))
        at += log2(sizes[name])
    return positions


def block_source(k_last, rows_log2, outer_bits, k_bits):
    """Source lanes of a block, after the transpose layer for a K-last operand.

    outer_bits and k_bits list, low bit first, where each bit of the output-dimension
    index and of the k index comes from; missing high bits are offset constants.
    """
    outer_width = rows_log2 if k_last else LANE_BITS - rows_log2
    k_width = LANE_BITS - outer_width
    if len(outer_bits) > outer_width or len(k_bits) > k_width:
        return None
    outer = outer_bits + [("c", None)] * (outer_width - len(outer_bits))
    k = k_bits + [("c", None)] * (k_width - len(k_bits))
    # K-last: lane = k * R + row after the transpose; otherwise lane = row(k) * C + outer
    return outer + k


def route_pattern(source):
    """Name and sizes of the pattern that gives this source map, or None."""
    if source is None:
        return None
    for k, (kind, position) in enumerate(source):
        if kind == "o" and position < k:
            return None
    copied = [p for kind, p in source if kind == "o"]
    if len(copied) != len(set(copied)):
        return None
    same = [kind == "o" and p == k for k, (kind, p) in enumerate(source)]
    const = [kind == "c" for kind, _ in source]
    if all(same):
        return ("identity",)
    if all(const):
        return ("broadcast",)
    low = next((k for k in range(LANE_BITS) if not same[k]), LANE_BITS)
    if all(const[low:]):
        return ("row multicast", low)
    high = next((k for k in range(LANE_BITS) if not const[k]), LANE_BITS)
    if all(same[high:]) and high > 0:
        return ("column multicast", high)
    band_end = next((k for k in range(low, LANE_BITS) if not const[k]), LANE_BITS)
    if all(same[band_end:]):
        return ("band", low, band_end - low)
    # Grid: keep the low bits, drop the next skip output bits, shift the rest down
    shifted = [k for k in range(low, LANE_BITS) if source[k][0] == "o"]
    if shifted and shifted == list(range(low, low + len(shifted))):
        skip = source[low][1] - low
        if skip > 0 and all(source[k][1] == k + skip for k in shifted) and all(
                const[low + len(shifted):]):
            return ("grid", low, skip)
    return None


def bits(positions):
    return [("o", p) for p in positions]


def held_k(k_last, pos):
    """k bits of a preload: k = 4 ek + p for PE row (or column) p.

    A K-last held operand has k inside its rows, so p is an offset constant of the lane. An
    operand stored with k as rows is read at a row stride of four rows, so p moves into the
    block address and the rows are ek alone.
    """
    if k_last:
        return [("c", None), ("c", None)] + bits(pos["ek"])
    return bits(pos["ek"])


def route_options(mode, step, sizes):
    """Every engine field order and block rows of each operand whose routes are named patterns.

    OS: A lane i of engine (er, ec, ek) is A[4 er + i, ek] and B lane j is B[ek, 4 ec + j].
    WS: A lane i is A[er, 4 ek + i] and the preload of PE row p gives B[4 ek + p, 4 ec + j].
    IS mirrors WS with the operands exchanged. The reduced lanes must leave ec below er in
    OS and WS and er below ec in IS, so a drained row is whole segments of one output row.
    Returns (order, {"A": [(rows, pattern), ...], "B": [...]}) for each usable order.
    """
    options = []
    for order in ENGINE_FIELD_ORDERS:
        pos = engine_positions(order, sizes)
        kept = [name for name in order if name != "ek"]
        segments_first = ["er", "ec"] if mode == "IS" else ["ec", "er"]
        if sizes["er"] > 1 and sizes["ec"] > 1 and kept != segments_first:
            continue
        lane = [("o", 0), ("o", 1)]
        if mode == "OS":
            a = (lane + bits(pos["er"]), bits(pos["ek"]))
            b = (lane + bits(pos["ec"]), bits(pos["ek"]))
        elif mode == "WS":
            a = (bits(pos["er"]), lane + bits(pos["ek"]))
            b = (lane + bits(pos["ec"]), held_k(step["b_k_last"], pos))
        else:
            a = (lane + bits(pos["er"]), held_k(step["a_k_last"], pos))
            b = (bits(pos["ec"]), lane + bits(pos["ek"]))
        found = {}
        for name, (outer, k), k_last in (("A", a, step["a_k_last"]), ("B", b, step["b_k_last"])):
            found[name] = []
            for rows_log2 in range(log2(BLOCK_ROWS_MAX) + 1):
                pattern = route_pattern(block_source(k_last, rows_log2, outer, k))
                if pattern:
                    found[name].append((1 << rows_log2, pattern))
        if found["A"] and found["B"]:
            options.append((order, found))
    return options


# Fetches
#
# Every fetched block reads its 16 words. The port's reuse of the previous block is not
# counted, because drains write during every tile and each granted write turns it off.


class Geometry:
    """Blocks of one operand: R rows of the output dimension (K-last) or of k."""

    def __init__(self, k_last, rows):
        self.k_last = k_last
        self.rows = rows
        self.per_row = BLOCK_VALUES // rows

    def block(self, outer, k):
        if self.k_last:
            return outer // self.rows, k // self.per_row
        return k // self.rows, outer // self.per_row


def os_port_blocks(tiles, er, ec, ek, operand, geometry):
    """Blocks one port fetches over an OS command. Slots that need the same block at a step
    share a hold entry, and the others keep a hold entry of their own."""
    outer_step = PE_DIM * (er if operand == "A" else ec)
    tags = [None] * HOLD_ENTRIES
    count = 0
    for tile_k, slots in tiles:
        for t in range(tile_k):
            needs = []
            for slot in slots:
                if slot is None:
                    needs.append(None)
                    continue
                m, n, _, _, first, stride = slot
                outer = m if operand == "A" else n
                needs.append(geometry.block(outer_step * outer, ek * (first + stride * t)))
            for block in needs:
                if block is None:
                    continue
                entry = needs.index(block)
                if tags[entry] != block:
                    tags[entry] = block
                    count += 1
    return count


def stream_blocks(k_sets, held_sets, per_set, stream, ek, geometry):
    """Blocks the streaming port fetches over a WS or IS command, through one hold entry."""
    tag, count = None, 0
    for _ in range(held_sets):
        for j in range(k_sets):
            for s in range(per_set):
                block = geometry.block(stream * s, PE_DIM * ek * j)
                if block != tag:
                    tag, count = block, count + 1
    return count


# Slots and cycles


def slot_tiling(m_blocks, n_blocks, k_steps):
    """Tiles of four slots over the output blocks: (k-steps a slot, slots) each.

    A slot is (m block, n block, part, parts, first k-step, k-step stride), or None when it
    idles. Blocks left over after the full tiles go to a command of their own whose slots
    split K into `parts`. Part q takes k-steps q, q + parts, q + 2 parts and so on, so every
    part holds data while k_steps >= parts. A part without data would leave the row unwritten (acc_first)
    or undrained (acc_last), because its update has no present lane.
    """
    if m_blocks % SLOTS == 0:
        label = "M"
        blocks = [(m, n) for n in range(n_blocks) for m in range(m_blocks)]
    elif n_blocks % SLOTS == 0:
        label = "N"
        blocks = [(m, n) for m in range(m_blocks) for n in range(n_blocks)]
    else:
        label = "N" if m_blocks == 1 else "M" if n_blocks == 1 else "MN"
        blocks = [(m, n) for m in range(m_blocks) for n in range(n_blocks)]
    full = len(blocks) // SLOTS * SLOTS
    tiles = [(k_steps, [(m, n, 0, 1, 0, 1) for m, n in blocks[i:i + SLOTS]])
             for i in range(0, full, SLOTS)]
    rest = blocks[full:]
    if rest:
        parts = SLOTS // math.gcd(len(rest), SLOTS)
        if k_steps >= parts:
            split = [(m, n, q, parts, q, parts) for m, n in rest for q in range(parts)]
            tiles += [(ceil_div(k_steps, parts), split[i:i + SLOTS])
                      for i in range(0, len(split), SLOTS)]
            label = (label + "+K") if full else "K"
        else:
            # Too short to split: the slots left over stay idle
            idle = [None] * (SLOTS - len(rest))
            tiles.append((k_steps, [(m, n, 0, 1, 0, 1) for m, n in rest] + idle))
            label += " (idle slots)"
    return label, tiles


def drained_rows(slots):
    """Only the last part of an output block drains, four rows of it."""
    return PE_DIM * sum(1 for slot in slots if slot and slot[2] == slot[3] - 1)


def writeback_round_trip():
    """Cycles from a tile's last step to the return of the credit of its last drained row."""
    drain_queue = DRAIN_ROWS_PER_TILE - SLOTS
    return (1 + DNET_LATENCY + CE_OS_DRAIN_DELAY + drain_queue + 1 + RNET_LATENCY
            + ACC_LATENCY + WRITEBACK_LATENCY)


def tile_cycles(steps, drained):
    """Cycles of one OS tile of four slots.

    Its 16 updates take a reduction-network cycle each. The writeback credits of its
    drained rows are taken at issue and come back one round trip later, so the tiles in
    flight during a round trip must fit the writeback buffer, or every tile waits.
    """
    cycles = max(steps, DRAIN_ROWS_PER_TILE)
    in_flight = ceil_div(writeback_round_trip(), cycles)
    if drained * in_flight > WB_ENTRIES:
        cycles += writeback_round_trip()
    return cycles


# Candidates, with the cycles of the issue stage before fetches are counted


def os_candidates(step):
    for er, ec, ek in grids():
        if ek > step["K"]:
            continue
        if not operand_fits(step["a_k_last"], PE_DIM * er, ek):
            continue
        if not operand_fits(step["b_k_last"], PE_DIM * ec, ek):
            continue
        if not segment_ok(PE_DIM * ec, er, step["N"]):
            continue
        routes = route_options("OS", step, dict(er=er, ec=ec, ek=ek))
        if not routes:
            continue
        m_blocks = ceil_div(step["M"], PE_DIM * er)
        n_blocks = ceil_div(step["N"], PE_DIM * ec)
        k_steps = ceil_div(step["K"], ek)
        label, tiles = slot_tiling(m_blocks, n_blocks, k_steps)
        cycles = sum(tile_cycles(SLOTS * k, drained_rows(slots)) for k, slots in tiles)
        # Every drained row is er segments of the words that hold its 4 ec lanes
        row_words = er * ceil_div(min(PE_DIM * ec, step["N"]), WORD_VALUES)
        writeback = sum(drained_rows(slots) for _, slots in tiles) * row_words / cycles
        yield dict(mode="OS", er=er, ec=ec, ek=ek, slots=label, tiles=tiles, k_steps=k_steps,
                   steps=cycles, preload=0, writeback=writeback, routes=routes)


def stationary_candidates(step, mode):
    """WS holds B and streams A, IS holds A and streams B, with K split over ek engines.

    The streamed side gives `stream` rows (m for WS, n for IS) of 4 ek k a step. The held
    side has 4 ek k by 4 `held` values a slot, and each of the four preload steps of a slot
    reads one block (ek k by 4 held values), which the route search checks.
    """
    ws = mode == "WS"
    streamed_k_last = step["a_k_last"] if ws else step["b_k_last"]
    stream_len = step["M"] if ws else step["N"]
    held_len = step["N"] if ws else step["M"]
    for stream, held, ek in grids():
        if ek > ceil_div(step["K"], PE_DIM):
            continue
        if not operand_fits(streamed_k_last, stream, PE_DIM * ek):
            continue
        if not segment_ok(PE_DIM * held, stream, held_len):
            continue
        sizes = dict(er=stream, ec=held, ek=ek) if ws else dict(er=held, ec=stream, ek=ek)
        routes = route_options(mode, step, sizes)
        if not routes:
            continue
        k_sets = ceil_div(step["K"], PE_DIM * ek)
        held_sets = ceil_div(held_len, PE_DIM * held)
        per_set = ceil_div(stream_len, stream)
        # The next set is preloaded into another slot while this one computes. A set of
        # fewer steps than the preload, or than the update gap, waits for it.
        per_set_cycles = max(per_set, PRELOAD_STEPS, FADD_LATENCY)
        cycles = k_sets * held_sets * per_set_cycles
        # The last K set drains a row a step, and its credits come back one chain round
        # trip later, so a buffer smaller than the round trip slows that set down
        round_trip = writeback_round_trip() - CE_OS_DRAIN_DELAY - DRAIN_ROWS_PER_TILE \
            + SLOTS + CE_CHAIN_LATENCY
        if round_trip > WB_ENTRIES:
            cycles += held_sets * per_set_cycles * (round_trip - WB_ENTRIES) // WB_ENTRIES
        # One update a step of `stream` segments of 4 held lanes, drained in the last K set
        row_words = stream * ceil_div(min(PE_DIM * held, held_len), WORD_VALUES)
        writeback = row_words * per_set * held_sets / cycles
        yield dict(mode=mode, er=stream if ws else held, ec=held if ws else stream, ek=ek,
                   slots="sets", k_sets=k_sets, held_sets=held_sets, per_set=per_set,
                   steps=cycles, preload=PRELOAD_STEPS, writeback=writeback, routes=routes)


def count_fetches(step, c):
    """Pick the block rows with the fewest fetched blocks and count both ports.

    Fills in the route, the blocks of each port and the fetched words a cycle. A port takes
    at most one block a cycle, so a command that needs more runs at the port's pace.
    """
    per_rows = {}

    def blocks(operand, rows):
        key = (operand, rows)
        if key not in per_rows:
            k_last = step["a_k_last"] if operand == "A" else step["b_k_last"]
            geometry = Geometry(k_last, rows)
            if c["mode"] == "OS":
                per_rows[key] = os_port_blocks(c["tiles"], c["er"], c["ec"], c["ek"], operand,
                                               geometry)
            elif (operand == "A") == (c["mode"] == "WS"):
                stream = c["er"] if c["mode"] == "WS" else c["ec"]
                per_rows[key] = stream_blocks(c["k_sets"], c["held_sets"], c["per_set"], stream,
                                              c["ek"], geometry)
            else:
                per_rows[key] = c["k_sets"] * c["held_sets"] * PRELOAD_STEPS
        return per_rows[key]

    best = None
    for order, found in c["routes"]:
        for a_rows, a_pattern in found["A"]:
            for b_rows, b_pattern in found["B"]:
                counts = (blocks("A", a_rows), blocks("B", b_rows))
                if best is None or sum(counts) < sum(best[0]):
                    best = (counts, order, (a_rows, a_pattern), (b_rows, b_pattern))
    counts, order, a_route, b_route = best
    c["route"] = (order, dict(A=a_route, B=b_route))
    c["steps"] = max(c["steps"], *counts)
    c["blocks"] = counts
    c["words"] = BLOCK_WORDS * sum(counts) / c["steps"]
    c["port_rate"] = max(counts) / c["steps"]
    return c


@functools.lru_cache(maxsize=None)
def plan_mode(shape, mode, wb_entries):
    """The best plan of one step in one mode: fewest cycles, then fewest fetched words."""
    step = dict(zip(("M", "K", "N", "a_k_last", "b_k_last"), shape))
    if mode == "OS":
        candidates = list(os_candidates(step))
    else:
        candidates = list(stationary_candidates(step, mode))
    candidates.sort(key=lambda c: c["steps"] + c["preload"])
    best = None
    for c in candidates:
        if best and c["steps"] + c["preload"] > best["steps"] + best["preload"]:
            break
        c = count_fetches(step, c)
        # Both fetch ports and the writeback share the banks
        if c["words"] + c["writeback"] > BANK_WORDS:
            continue
        if best is None or (c["steps"] + c["preload"], c["words"]) < (
                best["steps"] + best["preload"], best["words"]):
            best = c
    return best


# Legality


def violations(step, plan):
    """Rules of the planned command fields that this plan breaks, as text."""
    found = []
    order, routes = plan["route"]
    for operand in ("A", "B"):
        pattern = routes[operand][1]
        if pattern[0] in ("band", "grid") and pattern[1] + pattern[2] > LANE_BITS:
            found.append("%s %s route with L + S above log2 LANES" % (operand, pattern[0]))
    ek_bits = engine_positions(order, dict(er=plan["er"], ec=plan["ec"], ek=plan["ek"]))["ek"]
    g = len(ek_bits)
    if g and ek_bits[0] + g > LANE_BITS:
        found.append("reduction with p + g above log2 LANES")

    # Drain segments: OS and WS drain 4 ec lanes of er output rows, IS 4 er lanes of ec
    if plan["mode"] == "IS":
        segments, lanes, extent = plan["ec"], PE_DIM * plan["er"], step["M"]
    else:
        segments, lanes, extent = plan["er"], PE_DIM * plan["ec"], step["N"]
    out_lanes = min(lanes, extent)
    if out_lanes > LANES >> (g + log2(segments)):
        found.append("output lanes above LANES >> (g + G)")
    if not segment_ok(lanes, segments, extent):
        found.append("segment of %d lanes is not whole words" % lanes)
    if segments > 1:
        pitch = ceil_div(extent, WORD_VALUES)
        spacing = PE_DIM * pitch if plan["mode"] == "OS" else pitch
        words = ceil_div(out_lanes, WORD_VALUES)
        if spacing < words or (segments - 1) * spacing + words > ADDRESS_WORDS:
            found.append("drain segments overlap")

    # Every part of a K split, and the last K set of WS and IS, holds data
    if plan["mode"] == "OS":
        for _, slots in plan["tiles"]:
            for slot in slots:
                if slot and slot[4] >= plan["k_steps"]:
                    found.append("K part %d of %d has no k-step" % (slot[2], slot[3]))
    elif PE_DIM * plan["ek"] * (plan["k_sets"] - 1) >= step["K"]:
        found.append("last K set has no k")
    return found


# The reference layer


def reference_steps(ranks):
    r0, r1, r2, r3 = ranks
    tokens, d1, d2, d3 = 64, 8, 12, 8
    rows = [
        # name, pass, M, K, N, A K-last, B K-last, reads the previous step's result. A step
        # that reads a result from further back finds it retired, because the step between
        # takes longer than a retirement.
        ("F1", "forward", d2 * r1, r2, d3 * r3, True, False, False),
        ("F2", "forward", tokens, r0, d1 * r1, True, False, False),
        ("F3", "forward", tokens * d1, r1, d2 * d3 * r3, True, False, True),
        ("B1", "backward", tokens * d1, d2 * d3 * r3, r1, True, True, False),
        ("B2", "backward", r1, tokens * d1, d2 * d3 * r3, False, False, False),
        ("B3", "backward", tokens, d1 * r1, r0, True, True, False),
        ("B4", "backward", r2, d2 * r1, d3 * r3, False, False, False),
        ("B5", "backward", r0, tokens, d1 * r1, False, False, False),
        ("B6", "backward", d2 * r1, d3 * r3, r2, True, True, False),
    ]
    keys = ("name", "pass", "M", "K", "N", "a_k_last", "b_k_last", "depends")
    return [dict(zip(keys, row)) for row in rows]


def shape_of(step):
    return (step["M"], step["K"], step["N"], step["a_k_last"], step["b_k_last"])


def retire_latency(mode):
    """Cycles from the issue of a command's last step to its retirement."""
    if mode == "OS":
        engine = CE_OS_DRAIN_DELAY + DRAIN_ROWS_PER_TILE - SLOTS + 1
    else:
        engine = CE_CHAIN_LATENCY
    return 1 + DNET_LATENCY + engine + 1 + RNET_LATENCY + ACC_LATENCY + WRITEBACK_LATENCY


def restart_latency():
    """Cycles from a retirement to the first step of a command that waited for it."""
    return 1 + DECODE_TO_EXPAND + UMEM_READ_LATENCY + FIRST_BLOCK_WAIT


def plan_layer(ranks, modes=("OS", "WS")):
    """Choose every step and count the cycles of the two measured windows."""
    steps = reference_steps(ranks)
    windows = {}
    previous = None
    for step in steps:
        choices = [plan_mode(shape_of(step), mode, WB_ENTRIES) for mode in ("OS", "WS", "IS")
                   if mode in modes]
        choices = [c for c in choices if c]
        if not choices:
            sys.exit("%s has no plan in modes %s" % (step["name"], " ".join(modes)))
        # Prefer the previous command's mode on a tie, because a mode change costs cycles
        prior = previous["mode"] if previous and previous["pass"] == step["pass"] else None
        choice = min(choices, key=lambda c: (c["steps"] + c["preload"], c["mode"] != prior,
                                             c["words"]))
        step.update(choice)
        step["macs"] = step["M"] * step["K"] * step["N"]

        window = windows.setdefault(step["pass"], dict(cycles=0, macs=0, last=None))
        gap = 0
        last = window["last"]
        if last is None:
            gap = FETCH_LATENCY + DECODE_TO_EXPAND + UMEM_READ_LATENCY + FIRST_BLOCK_WAIT + 1
        elif step["depends"]:
            gap = retire_latency(last["mode"]) + restart_latency()
        elif last["mode"] in ("WS", "IS") and step["mode"] != last["mode"]:
            gap = MODE_EXIT
        elif last["mode"] == "OS" and step["mode"] != "OS":
            gap = MODE_ENTRY
        # A first preload overlaps nothing: it waits for every earlier command on its network
        first_preload = step["preload"] if step["mode"] != "OS" else 0
        # Bank-conflict stalls, scaled from the full fetch rate by the step's own rate
        stall = round(CONFLICT_STALL * step["steps"] * step["words"] / FULL_RATE_WORDS)
        step["cycles"] = step["steps"] + first_preload + stall
        step["gap"] = gap
        step["utilization"] = step["macs"] / (MACS * step["cycles"])
        window["cycles"] += gap + step["cycles"]
        window["macs"] += step["macs"]
        window["last"] = step
        previous = step
    for window in windows.values():
        window["cycles"] += retire_latency(window["last"]["mode"]) + WINDOW_TAIL
    return steps, windows


def check_ranks(r3_values):
    """Legality of every plan of every step and mode over ranks 1 to 32."""
    shapes = {}
    for r0 in range(1, 33):
        for r1 in range(1, 33):
            for r2 in range(1, 33):
                for r3 in r3_values:
                    for step in reference_steps((r0, r1, r2, r3)):
                        shapes.setdefault(shape_of(step), step)
    plans, failures = 0, []
    for shape, step in sorted(shapes.items()):
        for mode in ("OS", "WS", "IS"):
            plan = plan_mode(shape, mode, WB_ENTRIES)
            if plan is None:
                continue
            plans += 1
            for text in violations(step, plan):
                failures.append("M %d K %d N %d %s: %s" % (shape[0], shape[1], shape[2], mode,
                                                            text))
    return len(shapes), plans, failures


def main():
    global WB_ENTRIES, CONFLICT_STALL
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ranks", type=int, nargs=4, default=(32, 32, 32, 1),
                        metavar=("R0", "R1", "R2", "R3"))
    parser.add_argument("--routes", action="store_true",
                        help="also print the engine field order, block rows and patterns")
    parser.add_argument("--wb-entries", type=int, default=64,
                        help="writeback buffer entries (64 in the RTL)")
    parser.add_argument("--modes", nargs="+", default=["OS", "WS"],
                        help="modes the plan may use (IS gives a transposed result)")
    parser.add_argument("--conflict-stall", type=float, default=0.0, metavar="PERCENT",
                        help="bank-conflict stall at 32 fetched words a cycle, scaled per step")
    parser.add_argument("--check", nargs="*", type=int, metavar="R3",
                        help="check the rules over r0, r1, r2 of 1 to 32 and these r3 (1 2)")
    args = parser.parse_args()
    WB_ENTRIES = args.wb_entries
    CONFLICT_STALL = args.conflict_stall / 100

    if args.check is not None:
        shapes, plans, failures = check_ranks(args.check or [1, 2])
        print("Legality check: %d step shapes, %d plans, %d rule violations" % (
            shapes, plans, len(failures)))
        for text in failures[:20]:
            print("  " + text)
        sys.exit(1 if failures else 0)

    steps, windows = plan_layer(tuple(args.ranks), tuple(args.modes))
    ranks = " ".join(map(str, args.ranks))
    print("Planning model, computed figures (not measured), ranks %s" % ranks)
    print("%-4s %5s %5s %5s  %-4s %-12s %-6s %5s %5s %5s %5s %5s %7s %6s" % (
        "step", "M", "K", "N", "mode", "Er x Ec x Ek", "slots", "gap", "A wd", "B wd", "blk",
        "wb", "cycles", "util"))
    for s in steps:
        grid = "%d x %d x %d" % (s["er"], s["ec"], s["ek"])
        a_words, b_words = (BLOCK_WORDS * n / s["steps"] for n in s["blocks"])
        print("%-4s %5d %5d %5d  %-4s %-12s %-6s %5d %5.1f %5.1f %5.2f %5.2f %7d %5.1f%%" % (
            s["name"], s["M"], s["K"], s["N"], s["mode"], grid, s["slots"], s["gap"], a_words,
            b_words, s["port_rate"], s["writeback"], s["cycles"], 100 * s["utilization"]))
        if args.routes:
            order, found = s["route"]
            print("     engine fields %s (low first); A %d-row block, %s; B %d-row block, %s" % (
                "/".join(order), found["A"][0], " ".join(map(str, found["A"][1])),
                found["B"][0], " ".join(map(str, found["B"][1]))))
    total_macs = sum(w["macs"] for w in windows.values())
    total_cycles = sum(w["cycles"] for w in windows.values())
    for name in ("forward", "backward"):
        w = windows[name]
        print("%-8s %9d MACs %7d cycles %5.1f%%" % (name, w["macs"], w["cycles"],
                                                   100 * w["macs"] / (MACS * w["cycles"])))
    print("%-8s %9d MACs %7d cycles %5.1f%% (requirement 85%%)" % (
        "combined", total_macs, total_cycles, 100 * total_macs / (MACS * total_cycles)))


if __name__ == "__main__":
    main()
