#!/usr/bin/env python3
"""Random CONTRACT loop nests and their steps as the interface specification defines them.

Writes one case file for the fnp_cmd testbench: the ring image, the ring head,
and per command the expected steps and the expected block fetches of each
operand. Steps follow the sections Contraction, Steps, Operands and Reduction
of the specification, and nothing here is taken from the RTL. With --fields it
writes directed CONTRACTs and the error code that the CONTRACT field rules give
each of them instead.
"""

import argparse
import itertools
import random

ACC_ROWS = 512
ERR_ILLEGAL_FIELD = 3
HOLD_ENTRIES = 4

OP_LOOP = 1
OP_CONFIG = 3
OP_CONTRACT = 4

# PREC with ACCUM_PREC = FP32, so the accumulator class resolves to FP32
PREC_ACCUM_FP32 = 0x40

FMT_BF16 = 0
FMT_FP32 = 1
FMT_ACT = 4
FMT_WGT = 5
FMT_GRAD = 6
FMT_ACCUM = 7


def words_to_hex(words):
    """A command as 128 hex digits, w15 first."""
    assert len(words) == 16
    return "".join(f"{w & 0xFFFFFFFF:08x}" for w in reversed(words))


def loop_command(level, lvl):
    w = [0] * 16
    w[0] = OP_LOOP | (level << 12)
    w[1] = lvl["trip"] | (lvl["pe_reduce"] << 16) | (lvl["acc_reduce"] << 17)
    w[2] = lvl["a_addr"] | (lvl["b_addr"] << 16)
    w[3] = (lvl["a_offset"] | (lvl["b_offset"] << 8) | (lvl["row"] << 16)
            | (lvl["lane_offset"] << 25))
    w[4] = (lvl["drain"] | (lvl["slot"] << 16) | (lvl["a_entry"] << 18)
            | (lvl["b_entry"] << 20) | (lvl["pe_index"] << 22))
    w[5] = (lvl["a_rows_tail"] | (lvl["a_cols_tail"] << 5) | (lvl["b_rows_tail"] << 13)
            | (lvl["b_cols_tail"] << 18))
    w[6] = lvl["out_tail"]
    return w


def contract_command(c):
    assert 0 <= c["drain_pitch"] < (1 << 16) and 0 <= c["lane_offset"] < 16
    w = [0] * 16
    w[0] = (OP_CONTRACT | (c["mode"] << 12) | (c["kind"] << 16) | (c["accumulate"] << 17)
            | (c["drain"] << 18) | (c["a_fmt"] << 19) | (c["b_fmt"] << 22)
            | (c["acc_fmt"] << 25) | (c["drain_fmt"] << 28))
    w[1] = c["a_addr"] | (c["b_addr"] << 16)
    w[2] = c["a_stride"] | (c["b_stride"] << 16)
    w[3] = (c["a_rows_log2"] | (c["b_rows_log2"] << 3) | (c["a_transpose"] << 6)
            | (c["b_transpose"] << 9) | ((c["a_pattern"] & 3) << 12)
            | ((c["b_pattern"] & 3) << 14) | (c["a_group"] << 16) | (c["b_group"] << 19)
            | (c["reduce"] << 22) | (c["depth"] << 25) | ((c["a_pattern"] >> 2) << 28)
            | ((c["b_pattern"] >> 2) << 29))
    w[4] = c["a_offset"] | (c["b_offset"] << 8) | (c["row"] << 16) | (c["lane_offset"] << 25)
    w[5] = c["drain_addr"] | (c["drain_pitch"] << 16)
    w[6] = (c["a_rows"] | (c["a_cols"] << 5) | (c["b_rows"] << 13) | (c["b_cols"] << 18)
            | (c.get("a_skip", 0) << 26) | (c.get("b_skip", 0) << 29))
    w[7] = (c["out_lanes"] | (c["slot"] << 8) | (c["a_entry"] << 10) | (c["b_entry"] << 12)
            | (c["pe_index"] << 14) | (c.get("reduce_lanes", 0) << 16)
            | (c.get("reduce_pos", 0) << 19) | (c.get("pair", 0) << 22)
            | (c.get("segments", 0) << 23))
    for word, region in enumerate(c.get("regions", [])):
        w[8 + word] = region
    return w


def reduction(c):
    """The reduction lanes g and position p that a CONTRACT selects."""
    if c.get("reduce_lanes", 0) == 0:
        return c["reduce"], 2
    return c["reduce_lanes"], c.get("reduce_pos", 0)


def segment_stride(c):
    """Words between drain segments: PE_DIM pitches in OS, one pitch in WS and IS."""
    return (c["drain_pitch"] * (4 if c["mode"] == 0 else 1)) % (1 << 16)


def field_error(c, levels, lanes):
    """True when a CONTRACT breaks a field rule of the specification (section CONTRACT).

    Covers the rules of the tiling fields and the older ones that they
    replace or touch: patterns, skips, the reduction, output lanes, the lane
    offset, drain segments and PAIR. Formats and regions are left valid.
    """
    lane_log2 = lanes.bit_length() - 1
    engine_log2 = lane_log2 - 2
    for operand in ("a", "b"):
        pattern = c[f"{operand}_pattern"]
        if pattern > 5:
            return True
        if pattern in (4, 5) and c[f"{operand}_group"] + c.get(f"{operand}_skip", 0) > lane_log2:
            return True
    if c["reduce"] > engine_log2:
        return True
    if c["reduce"] != 0 and c.get("reduce_lanes", 0) != 0:
        return True
    g, p = reduction(c)
    if c.get("reduce_lanes", 0) != 0:
        if p + g > lane_log2 or p not in (0, 2, lane_log2 - g):
            return True
    segments = c.get("segments", 0)
    width = lanes >> (g + segments)
    out = c["out_lanes"]
    if out == 0 or out > width:
        return True
    if 8 * c["lane_offset"] + ((1 << segments) - 1) * width + out - 1 > lanes - 1:
        return True
    if c["drain"] and segments > 0:
        per_word = 4 if c["drain_fmt"] == FMT_FP32 else 8
        if out % per_word or width % per_word:
            return True
        words = out // per_word
        spacing = c["drain_pitch"] * (4 if c["mode"] == 0 else 1)
        if spacing < words or ((1 << segments) - 1) * spacing + words > (1 << 16):
            return True
    if c.get("pair", 0):
        lvl = levels[0]
        if (lvl["trip"] != 2 or lvl["pe_reduce"] or lvl["acc_reduce"] or lvl["out_tail"]
                or lvl["row"] % ACC_ROWS or lvl["lane_offset"] % (lanes // 8)
                or lvl["drain"] % (1 << 16) or g < 1 or c["mode"] == 0):
            return True
    return False


def random_level(rng, lanes, trip_max):
    reuse = rng.random() < 0.5
    return {
        "trip": rng.randint(1, trip_max),
        "pe_reduce": int(rng.random() < 0.4),
        "acc_reduce": int(rng.random() < 0.4),
        # Small increments give blocks that the hold entries already hold
        "a_addr": (rng.choice([0, 0, 16, 32, rng.randrange(1 << 16)]) if reuse
                   else rng.randrange(1 << 16)),
        "b_addr": rng.choice([0, 0, 16, rng.randrange(1 << 16)]),
        "a_offset": rng.randrange(128),
        "b_offset": rng.randrange(128),
        "row": rng.randrange(ACC_ROWS),
        "lane_offset": rng.randrange(16),
        "drain": rng.randrange(1 << 16),
        "slot": rng.randrange(4),
        "a_entry": rng.randrange(4),
        "b_entry": rng.randrange(4),
        "pe_index": rng.randrange(4),
        "a_rows_tail": rng.choice([0, 0, rng.randint(1, 16)]),
        "a_cols_tail": rng.choice([0, 0, rng.randint(1, lanes)]),
        "b_rows_tail": rng.choice([0, 0, rng.randint(1, 16)]),
        "b_cols_tail": rng.choice([0, 0, rng.randint(1, lanes)]),
        "out_tail": rng.choice([0, 0, rng.randint(1, lanes)]),
    }


def random_contract(rng, lanes, depth):
    lane_log2 = lanes.bit_length() - 1
    engine_log2 = (lanes // 4).bit_length() - 1
    rows_log2_max = (lanes // 8).bit_length() - 1
    a_rows_log2 = rng.randint(0, rows_log2_max)
    b_rows_log2 = rng.randint(0, rows_log2_max)
    reduce = rng.randint(0, engine_log2)
    out_full = lanes >> reduce
    out_lanes = rng.randint(1, out_full)
    lane_offset = rng.randint(0, (lanes - out_lanes) // 8)
    drain = int(rng.random() < 0.5)
    c = {
        "mode": rng.choice([0, 1, 2]),
        "kind": 0,
        "accumulate": int(rng.random() < 0.5),
        "drain": drain,
        "a_fmt": rng.choice([FMT_BF16, FMT_ACT]),
        "b_fmt": rng.choice([FMT_BF16, FMT_WGT, FMT_GRAD]),
        "acc_fmt": rng.choice([FMT_FP32, FMT_ACCUM]),
        "drain_fmt": rng.choice([FMT_BF16, FMT_FP32]),
        "a_addr": rng.randrange(1 << 16),
        "b_addr": rng.randrange(1 << 16),
        "a_stride": rng.randrange(1 << 16),
        "b_stride": rng.randrange(1 << 16),
        "a_rows_log2": a_rows_log2,
        "b_rows_log2": b_rows_log2,
        "a_transpose": rng.randint(0, lane_log2),
        "b_transpose": rng.randint(0, lane_log2),
        "a_pattern": rng.randrange(4),
        "b_pattern": rng.randrange(4),
        "a_group": rng.randint(0, lane_log2),
        "b_group": rng.randint(0, lane_log2),
        "reduce": reduce,
        "depth": depth,
        "a_offset": rng.randrange(lanes),
        "b_offset": rng.randrange(lanes),
        "row": rng.randrange(ACC_ROWS),
        "lane_offset": lane_offset,
        "drain_addr": rng.randrange(1 << 16),
        "drain_pitch": rng.randrange(1 << 16),
        "a_rows": rng.randint(1, 1 << a_rows_log2),
        "a_cols": rng.randint(1, lanes >> a_rows_log2),
        "b_rows": rng.randint(1, 1 << b_rows_log2),
        "b_cols": rng.randint(1, lanes >> b_rows_log2),
        "out_lanes": out_lanes,
        "slot": rng.randrange(4),
        "a_entry": rng.randrange(4),
        "b_entry": rng.randrange(4),
        "pe_index": rng.randrange(4),
    }
    if rng.random() < 0.5:
        tiling_fields(rng, c, lanes)
    return c


def tiling_fields(rng, c, lanes):
    """Patterns, skips, reduction lanes and drain segments of a legal CONTRACT."""
    lane_log2 = lanes.bit_length() - 1
    for operand in ("a", "b"):
        c[f"{operand}_pattern"] = rng.randrange(6)
        if c[f"{operand}_pattern"] >= 4:
            c[f"{operand}_skip"] = rng.randint(0, lane_log2 - c[f"{operand}_group"])
        else:
            c[f"{operand}_skip"] = rng.randrange(8)
    if rng.random() < 0.6:
        c["reduce"] = 0
        g = rng.randint(1, lane_log2)
        c["reduce_lanes"] = g
        c["reduce_pos"] = rng.choice(sorted({p for p in (0, 2, lane_log2 - g)
                                              if p + g <= lane_log2}))
    else:
        # The position is ignored while the lanes field is 0
        c["reduce_pos"] = rng.randrange(8)
    g, _ = reduction(c)
    segments = rng.randint(0, lane_log2 - g)
    width = lanes >> (g + segments)
    per_word = 4 if c["drain_fmt"] == FMT_FP32 else 8
    if c["drain"] and segments > 0:
        if width < per_word:
            segments = 0
            width = lanes >> g
        else:
            c["out_lanes"] = per_word * rng.randint(1, width // per_word)
            words = c["out_lanes"] // per_word
            scale = 4 if c["mode"] == 0 else 1
            most = ((1 << 16) - words) // ((1 << segments) - 1)
            c["drain_pitch"] = rng.randint(-(-words // scale), most // scale)
    if not (c["drain"] and segments > 0):
        c["out_lanes"] = rng.randint(1, width)
    c["segments"] = segments
    used = ((1 << segments) - 1) * width + c["out_lanes"]
    c["lane_offset"] = rng.randint(0, (lanes - used) // 8)


def make_pair(rng, c, level, lanes):
    """Level 0 as a pair: two indices that differ only in their operands."""
    level.update({"trip": 2, "pe_reduce": 0, "acc_reduce": 0, "out_tail": 0, "row": 0,
                  "lane_offset": 0, "drain": 0})
    c["pair"] = 1
    if reduction(c)[0] == 0:
        c["reduce"] = rng.randint(1, 2)
        width = lanes >> (c["reduce"] + c.get("segments", 0))
        c["out_lanes"] = min(c["out_lanes"], width)
        used = ((1 << c.get("segments", 0)) - 1) * width + c["out_lanes"]
        c["lane_offset"] = min(c["lane_offset"], (lanes - used) // 8)


# Field name in the CONTRACT and its range
SUM_FIELDS = {
    "a_addr": 1 << 16, "b_addr": 1 << 16, "a_offset": None, "b_offset": None,
    "a_entry": HOLD_ENTRIES, "b_entry": HOLD_ENTRIES, "row": ACC_ROWS, "lane_offset": None,
    "drain": 1 << 16, "slot": 4, "pe_index": 4,
}
BASE_NAME = {"drain": "drain_addr"}
EXTENTS = [("a_rows", "a_rows_tail"), ("a_cols", "a_cols_tail"), ("b_rows", "b_rows_tail"),
           ("b_cols", "b_cols_tail"), ("out_lanes", "out_tail")]


def operands_used(c):
    """Operands that a step reads: both in OS, A for WS compute and IS preload, B otherwise."""
    if c["mode"] == 0:
        return ("a", "b")
    return ("a",) if (c["mode"] == 1) == (c["kind"] == 0) else ("b",)


def expand(c, levels, lanes, command=0):
    """Steps of one CONTRACT in loop order, and the blocks each operand fetches.

    A step neither fetches nor installs the operand that its mode and kind do
    not use. Each step ends with the command's kind, its number and its mode,
    which the testbench uses to keep compute and preload steps apart.
    """
    ranges = dict(SUM_FIELDS)
    ranges["a_offset"] = lanes
    ranges["b_offset"] = lanes
    ranges["lane_offset"] = lanes // 8
    depth = c["depth"]
    used = levels[:depth]
    trips = [lvl["trip"] for lvl in used]
    tags = {"a": [None] * HOLD_ENTRIES, "b": [None] * HOLD_ENTRIES}
    fetches = {"a": [], "b": []}
    steps = []
    vectors = list(itertools.product(*[range(t) for t in reversed(trips)]))
    for number, outer_first in enumerate(vectors):
        idx = list(reversed(outer_first))
        value = {}
        for name, modulus in ranges.items():
            total = c[BASE_NAME.get(name, name)]
            for level, lvl in enumerate(used):
                total += idx[level] * lvl[name]
            value[name] = total % modulus
        at_last = [idx[level] == trips[level] - 1 for level in range(depth)]
        extent = {}
        for name, tail_name in EXTENTS:
            v = c[name]
            for level, lvl in enumerate(used):
                if at_last[level] and lvl[tail_name] != 0:
                    v = min(v, lvl[tail_name])
            extent[name] = v
        pe_first = all(idx[l] == 0 for l, lvl in enumerate(used) if lvl["pe_reduce"])
        pe_last = all(at_last[l] for l, lvl in enumerate(used) if lvl["pe_reduce"])
        acc_first = all(idx[l] == 0 for l, lvl in enumerate(used) if lvl["acc_reduce"])
        acc_last = all(at_last[l] for l, lvl in enumerate(used) if lvl["acc_reduce"])
        install = {"a": 0, "b": 0}
        for operand in operands_used(c):
            entry = value[f"{operand}_entry"]
            addr = value[f"{operand}_addr"]
            install[operand] = int(tags[operand][entry] != addr)
            if install[operand]:
                tags[operand][entry] = addr
                fetches[operand].append(addr)
        compute = c["kind"] == 0
        if not compute:
            op = 3
        elif acc_first and not c["accumulate"]:
            op = 0
        else:
            op = 1
        last = number == len(vectors) - 1
        g, p = reduction(c)
        tiling = [
            c["a_pattern"], c["a_group"], c.get("a_skip", 0),
            c["b_pattern"], c["b_group"], c.get("b_skip", 0),
            g, p, c.get("pair", 0), int(c.get("pair", 0) == 1 and idx[0] == 1),
            c.get("segments", 0), segment_stride(c),
        ]
        steps.append([
            install["a"], value["a_entry"], value["a_offset"], extent["a_rows"], extent["a_cols"],
            install["b"], value["b_entry"], value["b_offset"], extent["b_rows"], extent["b_cols"],
            value["slot"], value["pe_index"], int(pe_first), int(pe_last), value["row"], op,
            int(c["drain"] and acc_last and compute), value["drain"], value["lane_offset"],
            extent["out_lanes"], int(last and compute),
        ] + tiling + [c["kind"], command, c["mode"]])
    return steps, fetches


def dense_nest(rng, lanes, mode):
    """Two levels that reuse their blocks and touch a new row every step."""
    inner = random_level(rng, lanes, 1)
    outer = random_level(rng, lanes, 1)
    for lvl in (inner, outer):
        lvl.update({"a_addr": 0, "b_addr": 0, "a_entry": 0, "b_entry": 0,
                    "pe_reduce": 0, "acc_reduce": 0})
    if mode == 0:
        # Four slots innermost, K outermost reduced in the PEs
        inner.update({"trip": 4, "slot": 1, "row": 4})
        outer.update({"trip": 16, "pe_reduce": 1, "row": 0, "slot": 0})
    else:
        inner.update({"trip": 16, "row": 1, "slot": 0})
        outer.update({"trip": 4, "row": 16, "slot": 0})
    return [inner, outer]


def plain_level():
    return {"trip": 1, "pe_reduce": 0, "acc_reduce": 0, "a_addr": 0, "b_addr": 0,
            "a_offset": 0, "b_offset": 0, "row": 0, "lane_offset": 0, "drain": 0, "slot": 0,
            "a_entry": 0, "b_entry": 0, "pe_index": 0, "a_rows_tail": 0, "a_cols_tail": 0,
            "b_rows_tail": 0, "b_cols_tail": 0, "out_tail": 0}


def plain_contract():
    return {
        "mode": 1, "kind": 0, "accumulate": 0, "drain": 0, "a_fmt": FMT_BF16,
        "b_fmt": FMT_BF16, "acc_fmt": FMT_FP32, "drain_fmt": FMT_BF16, "a_addr": 0x100,
        "b_addr": 0x200, "a_stride": 0, "b_stride": 0, "a_rows_log2": 0, "b_rows_log2": 0,
        "a_transpose": 0, "b_transpose": 0, "a_pattern": 0, "b_pattern": 0, "a_group": 0,
        "b_group": 0, "reduce": 0, "depth": 1, "a_offset": 0, "b_offset": 0, "row": 0,
        "lane_offset": 0, "drain_addr": 0x4000, "drain_pitch": 0, "a_rows": 1, "a_cols": 1,
        "b_rows": 1, "b_cols": 1, "out_lanes": 1, "slot": 0, "a_entry": 0, "b_entry": 0,
        "pe_index": 0,
    }


def level_with(**changes):
    lvl = plain_level()
    lvl.update(changes)
    return lvl


def preload_pair(mode, pair, base):
    """A preload of slots base and base + 1, one PE line a step, a new block every step."""
    operand = "b" if mode == 1 else "a"
    levels = [level_with(trip=4, pe_index=1, **{f"{operand}_addr": 16}),
              level_with(trip=2, slot=1, **{f"{operand}_addr": 64})]
    c = plain_contract()
    c.update(mode=mode, kind=1, depth=2, slot=base, a_addr=0x1000 + 0x100 * pair,
             b_addr=0x2000 + 0x100 * pair)
    return levels, c


def compute_pair(mode, pair, base, rows):
    """Compute on slots base and base + 1, rows innermost, a new block every step."""
    operand = "a" if mode == 1 else "b"
    levels = [level_with(trip=rows, row=1, **{f"{operand}_addr": 16, f"{operand}_entry": 1}),
              level_with(trip=2, slot=1, acc_reduce=1)]
    c = plain_contract()
    c.update(mode=mode, depth=2, slot=base, row=(128 * pair) % ACC_ROWS,
             a_addr=0x4000 + 0x800 * pair, b_addr=0x8000 + 0x800 * pair)
    return levels, c


def compute_pair_slot_inner(mode, pair, base, rows):
    """Compute on slots base and base + 1 in turn every step, so both are read to the end."""
    operand = "a" if mode == 1 else "b"
    levels = [level_with(trip=2, slot=1, row=1, **{f"{operand}_addr": 16, f"{operand}_entry": 1}),
              level_with(trip=rows, row=2, **{f"{operand}_addr": 32})]
    c = plain_contract()
    c.update(mode=mode, depth=2, slot=base, row=(128 * pair) % ACC_ROWS,
             a_addr=0x4000 + 0x800 * pair, b_addr=0x8000 + 0x800 * pair)
    return levels, c


def os_tiles(pair):
    """One OS tile of four slots and eight k-steps a slot, its blocks held."""
    levels = [level_with(trip=4, slot=1, row=4), level_with(trip=8, pe_reduce=1)]
    c = plain_contract()
    c.update(mode=0, depth=2, row=(64 + 128 * pair) % ACC_ROWS, a_addr=0xC000 + 0x100 * pair,
             b_addr=0xD000 + 0x100 * pair)
    return levels, c


def overlapping_tiles(lanes):
    """OS tiles whose accumulation rows overlap those of the tile before.

    A CONTRACT first overwrites rows 100 to 107. Each CONTRACT after it
    accumulates one tile per step, or per two steps where level 0 reduces in
    the PEs, with the row moving by 3 or 2 from tile to tile, in one slot or
    in the next. Every tile drains all lanes in FP32, and the drain address
    moves with the row.
    """
    pitch = lanes // 4
    program = []
    overwrite = plain_contract()
    overwrite.update(mode=0, row=100, a_cols=lanes, b_cols=lanes, out_lanes=lanes)
    program.append(([level_with(trip=2, row=4, slot=1, a_addr=16, b_addr=16)], overwrite))
    for row_step, slot_step, inner in ((3, 0, 1), (2, 0, 1), (3, 1, 1), (3, 0, 2), (2, 1, 2)):
        tiles = level_with(trip=2, row=row_step, slot=slot_step, a_addr=16 * inner,
                           b_addr=16 * inner, drain=row_step * pitch)
        nest = [tiles]
        if inner > 1:
            nest = [level_with(trip=inner, pe_reduce=1, a_addr=16, b_addr=16), tiles]
        c = plain_contract()
        c.update(mode=0, accumulate=1, drain=1, drain_fmt=FMT_FP32, row=100, depth=len(nest),
                 a_cols=lanes, b_cols=lanes, out_lanes=lanes, drain_pitch=pitch)
        program.append((nest, c))
    return program


def stationary_program(scenario, mode, pairs):
    """Directed command lists: preload and compute pairs, or a chain of mode changes.

    b2b: pairs of one mode, slots 0 and 1 and slots 2 and 3 in turn, so each
    preload can run beside the compute command before it. cross: pairs on
    slots 0 and 1 whose mode alternates between WS and IS. modes: the WS and
    IS preloads first, then OS, WS, IS and OS compute commands, with the idle
    cycles that the specification gives for each change.
    """
    program = []
    gaps = []
    if scenario == "b2b":
        for pair in range(pairs):
            base = 2 * (pair % 2)
            program.append(preload_pair(mode, pair, base))
            program.append(compute_pair(mode, pair, base, 64))
            if pair:
                gaps.append(0)
    elif scenario == "cross":
        # Each preload writes the slots of the compute command just before it,
        # in the other mode, so it waits until that command's last step has
        # read every PE of them
        for pair in range(pairs):
            mode = 1 + pair % 2
            program.append(preload_pair(mode, pair, 0))
            program.append(compute_pair_slot_inner(mode, pair, 0, 8))
    else:
        program.append(preload_pair(1, 0, 0))
        program.append(preload_pair(2, 1, 2))
        program.append(os_tiles(0))
        program.append(compute_pair(1, 0, 0, 32))
        program.append(compute_pair(2, 1, 2, 32))
        program.append(os_tiles(1))
        gaps = [0, 12, 12]
    return program, gaps


def field_cases(lanes):
    """One CONTRACT per rule of the tiling fields, with its legal neighbour.

    Each case is (name, contract changes, level 0 changes, illegal as meant).
    The code that the file expects comes from field_error, and the meant
    outcome only guards the case itself.
    """
    lane_log2 = lanes.bit_length() - 1
    engine_log2 = lane_log2 - 2
    top = {"reduce_lanes": 1, "reduce_pos": lane_log2 - 1}
    quarter = lanes // 4
    fp32_segments = dict(top, drain=1, drain_fmt=FMT_FP32, segments=1)
    pair = {"pair": 1, "reduce": 1}
    pair_level = {"trip": 2}
    return [
        ("plain", {}, {}, False),
        ("pattern 6", {"a_pattern": 6}, {}, True),
        ("pattern 7", {"b_pattern": 7}, {}, True),
        ("band at the top", {"a_pattern": 4, "a_group": 2, "a_skip": lane_log2 - 2}, {}, False),
        ("band too wide", {"a_pattern": 4, "a_group": 3, "a_skip": lane_log2 - 2}, {}, True),
        ("grid at the top", {"b_pattern": 5, "b_group": 2, "b_skip": lane_log2 - 2}, {}, False),
        ("grid too wide", {"b_pattern": 5, "b_group": lane_log2, "b_skip": 1}, {}, True),
        ("skip of a multicast", {"a_pattern": 2, "a_group": lane_log2, "a_skip": 7}, {}, False),
        ("group too large", {"reduce": engine_log2 + 1}, {}, True),
        ("both reductions", {"reduce": 1, "reduce_lanes": 1}, {}, True),
        ("position past the lanes", {"reduce_lanes": lane_log2 - 1, "reduce_pos": 2}, {}, True),
        ("position 1", {"reduce_lanes": 1, "reduce_pos": 1}, {}, True),
        ("position 0", {"reduce_lanes": 2, "reduce_pos": 0}, {}, False),
        ("position 2", {"reduce_lanes": 2, "reduce_pos": 2}, {}, False),
        ("position at the top", top, {}, False),
        ("position ignored", {"reduce": 1, "reduce_pos": 5}, {}, False),
        ("every lane", {"reduce_lanes": lane_log2, "reduce_pos": 0}, {}, False),
        ("lanes past the segment", dict(top, segments=1, out_lanes=quarter + 1), {}, True),
        ("lanes of a whole segment", dict(top, segments=1, out_lanes=quarter), {}, False),
        ("output lanes 0", {"out_lanes": 0}, {}, True),
        ("last segment past the lanes",
         dict(top, segments=1, out_lanes=quarter, lane_offset=lanes // 16 + 1), {}, True),
        ("last segment on the last lane",
         dict(top, segments=1, out_lanes=quarter, lane_offset=lanes // 16), {}, False),
        ("segment of half a word", dict(fp32_segments, out_lanes=2, drain_pitch=16), {}, True),
        ("segment of a word", dict(fp32_segments, out_lanes=4, drain_pitch=16), {}, False),
        ("segment not a BF16 word",
         dict(fp32_segments, drain_fmt=FMT_BF16, out_lanes=4, drain_pitch=16), {}, True),
        ("segments on one word", dict(fp32_segments, mode=0, out_lanes=4, drain_pitch=0), {},
         True),
        ("segments a word apart", dict(fp32_segments, mode=0, out_lanes=4, drain_pitch=1), {},
         False),
        ("segments past the address space",
         dict(fp32_segments, mode=0, out_lanes=quarter, drain_pitch=1 << 14), {}, True),
        ("segments within the address space",
         dict(fp32_segments, mode=0, out_lanes=quarter,
              drain_pitch=((1 << 16) - quarter // 4) // 4), {}, False),
        ("segments without a drain", dict(fp32_segments, drain=0, out_lanes=2), {}, False),
    ] + ([
        ("segments one word past the address space",
         dict(fp32_segments, out_lanes=quarter, drain_pitch=(1 << 16) - quarter // 4 + 1), {},
         True),
        ("segments to the last word",
         dict(fp32_segments, out_lanes=quarter, drain_pitch=(1 << 16) - quarter // 4), {},
         False),
    ] if quarter > 4 else []) + [
        ("pair", pair, pair_level, False),
        ("pair of lanes", {"pair": 1, "reduce_lanes": 1, "reduce_pos": 0}, pair_level, False),
        ("pair of three", pair, {"trip": 3}, True),
        ("pair of one", pair, {"trip": 1}, True),
        ("pair reduced in the PEs", pair, dict(pair_level, pe_reduce=1), True),
        ("pair reduced in the accumulator", pair, dict(pair_level, acc_reduce=1), True),
        ("pair with a lanes tail", pair, dict(pair_level, out_tail=1), True),
        ("pair with a row increment", pair, dict(pair_level, row=1), True),
        ("pair with a lane-offset increment", pair, dict(pair_level, lane_offset=1), True),
        ("pair with a drain increment", pair, dict(pair_level, drain=1), True),
        ("pair without a reduction", {"pair": 1}, pair_level, True),
        ("pair in OS", dict(pair, mode=0), pair_level, True),
    ]


def write_fields(path, lanes):
    """Directed CONTRACTs, each behind its own LOOP, and the error code each must give."""
    ring = []
    groups = []
    for name, changes, level_changes, meant in field_cases(lanes):
        c = plain_contract()
        c.update(changes)
        level = plain_level()
        level.update(level_changes)
        illegal = field_error(c, [level], lanes)
        assert illegal == meant, name
        ring.append(loop_command(0, level))
        ring.append(contract_command(c))
        groups.append((len(ring), len(ring) - 1, ERR_ILLEGAL_FIELD if illegal else 0, name))
    with open(path, "w") as out:
        out.write(f"H {len(ring)}\n")
        for slot, words in enumerate(ring):
            out.write(f"C {slot} {words_to_hex(words)}\n")
        for head, index, code, name in groups:
            out.write(f"X {head} {index} {code} {name}\n")
        out.write("E\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--contracts", type=int, default=40)
    parser.add_argument("--lanes", type=int, default=128)
    parser.add_argument("--max-steps", type=int, default=400)
    parser.add_argument("--dense", action="store_true",
                        help="back-to-back contractions that should issue a step every cycle")
    parser.add_argument("--mode", type=int, choices=[0, 1, 2],
                        help="dataflow mode of every dense contraction")
    parser.add_argument("--aligned", action="store_true",
                        help="dense contractions start at slot 0, so no slot waits at their start")
    parser.add_argument("--fields", action="store_true",
                        help="directed CONTRACTs of the field rules and their error codes")
    parser.add_argument("--stationary", choices=["b2b", "modes", "cross"],
                        help="directed preload and compute sequences")
    parser.add_argument("--pairs", type=int, default=6)
    parser.add_argument("--overlap", action="store_true",
                        help="OS tiles whose accumulation rows overlap the tile before")
    args = parser.parse_args()
    if args.fields:
        write_fields(args.out, args.lanes)
        return

    rng = random.Random(args.seed)
    ring = [[OP_CONFIG, PREC_ACCUM_FP32] + [0] * 14]
    expected = []
    levels = [random_level(rng, args.lanes, 1) for _ in range(6)]
    for number, level in enumerate(levels):
        level["trip"] = 1
        ring.append(loop_command(number, level))
    gaps = []
    program = []
    if args.stationary:
        program, gaps = stationary_program(args.stationary, args.mode, args.pairs)
    if args.overlap:
        program = overlapping_tiles(args.lanes)
    if program:
        for nest, c in program:
            for level, lvl in enumerate(nest):
                levels[level] = lvl
                ring.append(loop_command(level, lvl))
            assert not field_error(c, levels, args.lanes)
            expected.append(expand(c, [dict(l) for l in levels], args.lanes, len(expected)))
            ring.append(contract_command(c))
    for _ in range(args.contracts if args.dense else 0):
        mode = rng.choice([0, 1, 2]) if args.mode is None else args.mode
        nest = dense_nest(rng, args.lanes, mode)
        for level, lvl in enumerate(nest):
            levels[level] = lvl
            ring.append(loop_command(level, lvl))
        c = random_contract(rng, args.lanes, 2)
        c["mode"] = mode
        c["drain"] = 0
        if args.aligned:
            c["slot"] = 0
        assert not field_error(c, levels, args.lanes)
        expected.append(expand(c, [dict(l) for l in levels], args.lanes, len(expected)))
        ring.append(contract_command(c))
    for _ in range(0 if args.dense or program else args.contracts):
        depth = rng.randint(1, 6)
        # Reload a random choice of levels, keeping the step count bounded
        for level in range(6):
            if rng.random() < 0.6:
                levels[level] = random_level(rng, args.lanes, 4)
                ring.append(loop_command(level, levels[level]))
        while True:
            count = 1
            for lvl in levels[:depth]:
                count *= lvl["trip"]
            if count <= args.max_steps:
                break
            shrink = rng.randrange(depth)
            levels[shrink]["trip"] = max(1, levels[shrink]["trip"] // 2)
            ring.append(loop_command(shrink, levels[shrink]))
        c = random_contract(rng, args.lanes, depth)
        if c["mode"] != 0 and rng.random() < 0.2:
            c["kind"] = 1
        # PAIR is legal in WS and IS only
        if rng.random() < 0.2 and c["mode"] != 0:
            make_pair(rng, c, levels[0], args.lanes)
            ring.append(loop_command(0, levels[0]))
        assert not field_error(c, levels, args.lanes)
        ring.append(contract_command(c))
        expected.append(expand(c, [dict(l) for l in levels], args.lanes, len(expected)))

    with open(args.out, "w") as out:
        out.write(f"H {len(ring)}\n")
        for slot, words in enumerate(ring):
            out.write(f"C {slot} {words_to_hex(words)}\n")
        for steps, fetches in expected:
            for step in steps:
                out.write("S " + " ".join(str(v) for v in step) + "\n")
            for operand in ("a", "b"):
                for addr in fetches[operand]:
                    out.write(f"F{operand.upper()} {addr}\n")
        for gap in gaps:
            out.write(f"G {gap}\n")
        out.write("E\n")


if __name__ == "__main__":
    main()
