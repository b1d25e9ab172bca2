#!/usr/bin/env python3
"""Choose the 5 x 11 XOR matrix H of the unified-memory bank map.

A word address W goes to row W[15:5] and bank W[4:0] ^ (H * W[15:5]) over
GF(2). Column j of H is the bank pattern that row bit j contributes. We pick
H by single blocks (strides 1 to 64, block shapes of 1 to 16 rows, every base
modulo 1024) and write it into the HASH_MATRIX constant of fnp_umem_pkg. We
then score it on the block walks of planned contractions and of the full-rate
stride sweeps, and climb from it on those walks, never raising a single-block
worst load. The climb's matrix is printed as a candidate and written instead
only with --take-climb.
"""

import argparse
import multiprocessing
import re
import sys
import types
from pathlib import Path

import numpy as np

import stream_model

BANK_BITS = 5
ROW_BITS = 11
BANKS = 1 << BANK_BITS
BLOCK_WORDS = 16
STRIDES = range(1, 65)
ROWS_LOG2 = range(5)
BASES = 1024

ROOT = Path(__file__).resolve().parents[2]
PACKAGE = ROOT / "rtl" / "umem" / "fnp_umem_pkg.sv"

# Plain fold W[4:0] ^ W[9:5] ^ W[14:10], for comparison
FOLD = [1 << (j % BANK_BITS) if j < 10 else 0 for j in range(ROW_BITS)]

# Walk scoring: offsets in words added to the planned A and B bases, the lag a
# walk may have without being counted, and the lengths and B offsets of the
# sweep walks
PLAN_OFFSETS = ((0, 0), (0, 16), (16, 48))
LAG_ALLOWED = 3
STRESS_STEPS = 256
UNIT_BLOCKS = 256
UNIT_OFFSETS = (0, 3)

# Matrix that the single-block search chose when it was last run, used unless
# --search-blocks runs that search again
SINGLE_BLOCK = [0x04, 0x03, 0x01, 0x05, 0x07, 0x02, 0x1F, 0x19, 0x17, 0x11, 0x0F]


def block_addresses(stride, rows_log2, bases):
    """Word addresses of one block per base, shape (bases, 16)."""
    rows = 1 << rows_log2
    words_per_row = BLOCK_WORDS // rows
    word = np.arange(BLOCK_WORDS)
    offset = (word // words_per_row) * stride + (word % words_per_row)
    return (bases[:, None] + offset[None, :]) & 0xFFFF


def row_table(columns, row_count):
    """H * row for every row value below row_count."""
    rows = np.arange(row_count)
    table = np.zeros(row_count, dtype=np.int64)
    for bit, column in enumerate(columns):
        table ^= np.where((rows >> bit) & 1, column, 0)
    return table


def banks_of(addresses, columns):
    table = row_table(columns, 1 << ROW_BITS)
    return (addresses & (BANKS - 1)) ^ table[(addresses >> BANK_BITS) & ((1 << ROW_BITS) - 1)]


def distinct_banks(addresses, columns):
    """Banks of the distinct words of each block. A stride below the row width
    names some words twice, and those repeats go to an extra bin that no
    matrix can help, so they are left out of the load."""
    ordered = np.sort(addresses, axis=-1)
    banks = banks_of(ordered, columns)
    repeat = np.zeros_like(ordered, dtype=bool)
    repeat[..., 1:] = ordered[..., 1:] == ordered[..., :-1]
    return np.where(repeat, BANKS, banks)


def fast_max_load(banks):
    flat = banks.reshape(-1, banks.shape[-1])
    bins = BANKS + 1
    index = (np.arange(flat.shape[0])[:, None] * bins + flat).ravel()
    counts = np.bincount(index, minlength=flat.shape[0] * bins)
    return counts.reshape(flat.shape[0], bins)[:, :BANKS].max(axis=1).reshape(banks.shape[:-1])


BLOCK_SETS = {}


def block_set(bases):
    """Sorted word addresses of every (stride, shape, base) block, with the
    repeats marked, built once per set of bases."""
    key = bases.tobytes()
    if key not in BLOCK_SETS:
        ordered = np.stack([np.stack([np.sort(block_addresses(stride, rows_log2, bases), axis=-1)
                                      for rows_log2 in ROWS_LOG2]) for stride in STRIDES])
        repeat = np.zeros_like(ordered, dtype=bool)
        repeat[..., 1:] = ordered[..., 1:] == ordered[..., :-1]
        BLOCK_SETS[key] = (ordered, repeat)
    return BLOCK_SETS[key]


def sweep(columns, bases):
    """Worst and mean block load per (stride, rows_log2)."""
    ordered, repeat = block_set(bases)
    banks = np.where(repeat, BANKS, banks_of(ordered, columns))
    loads = fast_max_load(banks)
    return loads.max(axis=-1).astype(np.int32), loads.mean(axis=-1)


def score(columns, bases):
    """Smaller is better: the worst load first, then the mean load."""
    worst, mean = sweep(columns, bases)
    return (int(worst.max()), round(float(mean.sum()), 3))


def pair_loads(columns, stride, rows_log2, rng, samples):
    """Loads of an A block and a B block of the same shape at independent bases."""
    base_a = rng.integers(0, BASES, samples)
    base_b = rng.integers(0, BASES, samples)
    banks = np.concatenate(
        [
            distinct_banks(block_addresses(stride, rows_log2, base_a), columns),
            distinct_banks(block_addresses(stride, rows_log2, base_b), columns),
        ],
        axis=1,
    )
    return fast_max_load(banks)


def climb(columns, bases, rounds):
    """Change one column at a time while the score improves."""
    best_score = score(columns, bases)
    for _ in range(rounds):
        improved = False
        for bit in range(6):
            for value in range(1, BANKS):
                trial = list(columns)
                trial[bit] = value
                trial_score = score(trial, bases)
                if trial_score < best_score:
                    columns, best_score, improved = trial, trial_score, True
        if not improved:
            break
    return columns, best_score


def search(rng, starts, rounds):
    # Climb from random starts on a sample of bases, aligned ones included,
    # then finish the best start on every base
    sample = np.unique(np.concatenate([np.arange(0, BASES, 16), rng.integers(0, BASES, 48)]))
    best = None
    best_score = None
    for _ in range(starts):
        columns = [int(c) for c in rng.integers(1, BANKS, 6)]
        columns, _ = climb(columns, sample, rounds)
        full = score(columns, np.arange(BASES))
        if best_score is None or full < best_score:
            best, best_score = columns, full
    best, _ = climb(best, np.arange(BASES), rounds)
    return best


def upper_columns(lower):
    """Columns 6 to 10 only matter past 2048 words. Keep all eleven distinct
    and make every column differ from the XOR of any two others."""
    columns = list(lower[:6])
    for _ in range(6, ROW_BITS):
        for value in range(BANKS - 1, 0, -1):
            pairs = {a ^ b for a in columns for b in columns}
            if value not in columns and value not in pairs:
                columns.append(value)
                break
        else:
            for value in range(BANKS - 1, 0, -1):
                if value not in columns:
                    columns.append(value)
                    break
    return columns


def as_rows(columns):
    """Bank bit i as a mask over row bits, the form the RTL uses."""
    return [sum(((column >> bank_bit) & 1) << bit for bit, column in enumerate(columns))
            for bank_bit in range(BANK_BITS)]


def report(name, columns, rng):
    every_base = np.arange(BASES)
    worst, mean = sweep(columns, every_base)
    aligned = np.zeros_like(worst)
    for rows_log2 in ROWS_LOG2:
        step = BLOCK_WORDS >> rows_log2
        aligned_worst, _ = sweep(columns, np.arange(0, BASES, step))
        aligned[:, rows_log2] = aligned_worst[:, rows_log2]
    print(f"{name}: columns (row bit 0 first) {[f'{c:02x}' for c in columns]}")
    print(f"{name}: rows of H (bank bit 0 first) {[f'{r:03x}' for r in as_rows(columns)]}")
    print("stride  worst load R=1,2,4,8,16   aligned worst   mean load   A+B worst/mean")
    for s_index, stride in enumerate(STRIDES):
        pair = [pair_loads(columns, stride, r, rng, 512) for r in ROWS_LOG2]
        pair_worst = max(int(p.max()) for p in pair)
        pair_mean = float(np.mean([p.mean() for p in pair]))
        print(f"{stride:6d}  {' '.join(f'{v:2d}' for v in worst[s_index])}"
              f"          {' '.join(f'{v:2d}' for v in aligned[s_index])}"
              f"   {mean[s_index].mean():9.3f}   {pair_worst:2d} / {pair_mean:.3f}")
    print(f"{name}: worst block load {worst.max()}, aligned worst {aligned.max()}, "
          f"(stride, shape) cases above 1: {(worst > 1).sum()} of {worst.size}")
    return worst


# Planned contractions


def block_words(addr, rows_log2, stride):
    rows = 1 << rows_log2
    per_row = BLOCK_WORDS // rows
    return [(addr + r * stride + w) & 0xFFFF for r in range(rows) for w in range(per_row)]


def read_words(blocks):
    """Words that a fetch port reads for a walk of blocks (None for no fetch).

    A block of consecutive words takes the words it shares with the previous
    such block of its port from that block. Every other word is read from its
    bank, a word that a block names twice as often as it is named, because the
    read port does not merge them."""
    words = []
    previous = None
    for block in blocks:
        if block is None:
            words.append([])
            continue
        contiguous = all(block[w] == block[0] + w for w in range(BLOCK_WORDS))
        named = list(block)
        if contiguous and previous is not None and 0 < block[0] - previous[0] < BLOCK_WORDS:
            named = [w for w in named if w > previous[-1]]
        previous = block if contiguous else None
        words.append(named)
    return words


def fetched_blocks(fm, commands, keep_held):
    """Blocks that each fetch port takes per compute step of the commands.

    A port fetches a block when the step's hold entry does not hold that
    address. With keep_held, a block still in any of the port's entries is
    not fetched again, which is how the planning model counts blocks."""
    walker = types.SimpleNamespace(levels=[fm.Level() for _ in range(fm.LOOP_LEVELS)])
    ports = ([], [])
    for words in commands:
        opcode = fm.field(words[0], 3, 0)
        if opcode == fm.OP_LOOP:
            walker.levels[fm.field(words[0], 14, 12)] = fm.Level(words)
        if opcode != fm.OP_CONTRACT:
            continue
        contract = fm.Contract(words)
        held = {side: [None] * 4 for side in "ab"}
        recent = {side: [] for side in "ab"}
        for step in fm.Model.steps(walker, contract):
            for port, side in zip(ports, "ab"):
                addr = step[side + "_addr"]
                if keep_held:
                    fetch = addr not in recent[side]
                    recent[side] = ([a for a in recent[side] if a != addr] + [addr])[-4:]
                else:
                    fetch = held[side][step[side + "_hold"]] != addr
                    held[side][step[side + "_hold"]] = addr
                port.append(block_words(addr, getattr(contract, side + "_rows_log2"),
                                        getattr(contract, side + "_stride")) if fetch else None)
    return ports


def planned_walks():
    """Walks of one copy of every planned window, per (shape, layout, stride).

    The windows are those of the planned stride cases of the reference model:
    both operands at the stride as row pitch, A at word 0 and B after it. Each
    entry holds the walk as the commands fetch it and as the plan counts it,
    and the plan's own block counts."""
    sys.path.insert(0, str(ROOT / "dv" / "model"))
    import fnp_model as fm
    import fnp_plan as fp
    import fnp_tiling as ft
    import perf_cases

    walks = {}
    for name, M, K, N, layout, (a_layout, b_layout) in perf_cases.plan_shapes():
        k_last = layout == "transposed"
        plan = ft.plan_mode((M, K, N, k_last, k_last), "OS", ft.WB_ENTRIES)
        for stride in STRIDES:
            umem = [0]

            def take(words):
                base = umem[0]
                umem[0] += (words + 15) & ~15
                return base

            def operand(rows, cols):
                flat = np.zeros(fp.StridedMatrix.span(rows, cols, stride), np.uint16)
                matrix = fp.StridedMatrix(flat, rows, cols, stride)
                matrix.base = take(matrix.words)
                return matrix

            a = operand(*((M, K) if a_layout == "mk" else (K, M)))
            b = operand(*((K, N) if b_layout == "kn" else (N, K)))
            c = fp.Matrix(np.zeros((M, N), np.uint16), 0, fp.ceil_div(N, 8))
            c.per_word = 8
            c.base = take(c.words)
            step = fp.TiledStep("copy", plan, a, a_layout, b, b_layout, c, fp.AccRows())
            walks[(name, layout, stride)] = {
                "commands": [read_words(p) for p in fetched_blocks(fm, step.commands, False)],
                "plan": [read_words(p) for p in fetched_blocks(fm, step.commands, True)],
                "blocks": plan["blocks"],
                "shape": "%d x %d x %d" % (M, K, N),
            }
    return walks


class Walks:
    """Word walks of several cases, scored by their bank lag.

    The lag of a walk is the most words that any bank is behind the steps when
    every word can be fetched from the first step on: the largest count of
    words of one bank in steps 0 to t, less t + 1. A bank that serves one word
    a cycle then delays the last step by about that many cycles."""

    def __init__(self, cases):
        words, index = [], []
        self.steps = max(len(ports[0]) for ports in cases)
        for case, ports in enumerate(cases):
            for port in ports:
                for step, step_words in enumerate(port):
                    words += step_words
                    index += [(case * self.steps + step) * BANKS] * len(step_words)
        self.count = len(cases)
        words = np.array(words, dtype=np.int64) & 0xFFFF
        self.low = words & (BANKS - 1)
        self.row = (words >> BANK_BITS) & ((1 << ROW_BITS) - 1)
        self.index = np.array(index, dtype=np.int64)
        self.ramp = np.arange(1, self.steps + 1)[None, :, None]

    def lags(self, table):
        banks = self.low ^ table[self.row]
        counts = np.bincount(self.index + banks, minlength=self.count * self.steps * BANKS)
        behind = counts.reshape(self.count, self.steps, BANKS).cumsum(axis=1) - self.ramp
        return np.maximum(behind.max(axis=(1, 2)), 0)


def shifted(ports, offsets):
    return [[[w + offset for w in step] for step in port] for port, offset in zip(ports, offsets)]


class Objective:
    """Bank lags of the planned walks and of the full-rate sweep walks.

    The sweep walks are those of the top-level stride sweep (A at word 0, B at
    0x2000) and of the unit sweep (B at word 16384 and 16387). The lag model
    ranks maps for them but misses their queues, so they only must not get
    worse than with the single-block matrix."""

    def __init__(self, walks, reference):
        self.keys = sorted(walks)
        self.commands = Walks([shifted(walks[k]["commands"], o) for k in self.keys
                               for o in PLAN_OFFSETS])
        self.plan = Walks([shifted(walks[k]["plan"], o) for k in self.keys for o in PLAN_OFFSETS])
        self.stress = Walks([[read_words(p) for p in stream_model.top_streams(s, t, STRESS_STEPS)]
                             for s in STRIDES for t in (False, True)])
        self.unit = Walks([[read_words(p) for p in stream_model.unit_streams(s, r, UNIT_BLOCKS, o)]
                           for o in UNIT_OFFSETS for s in STRIDES for r in ROWS_LOG2])
        table = row_table(reference, 1 << ROW_BITS)
        self.stress_reference = np.maximum(self.stress.lags(table), LAG_ALLOWED)
        self.unit_reference = np.maximum(self.unit.lags(table), LAG_ALLOWED)

    def parts(self, columns):
        table = row_table(columns, 1 << ROW_BITS)
        shape = (len(self.keys), len(PLAN_OFFSETS))
        return (self.commands.lags(table).reshape(shape), self.plan.lags(table).reshape(shape),
                self.stress.lags(table).reshape(len(STRIDES), 2), self.unit.lags(table))

    def score(self, columns):
        """Smaller is better: lag above LAG_ALLOWED summed over the planned
        walks (counted twice) and the top-level sweep walks, and a penalty for
        every cycle that a sweep walk gets worse than with the single-block
        matrix."""
        commands, plan, stress, unit = self.parts(columns)
        excess = [int(np.maximum(x - LAG_ALLOWED, 0).sum()) for x in (commands, plan, stress)]
        worse = [int(np.maximum(stress.reshape(-1) - self.stress_reference, 0).sum()),
                 int(np.maximum(unit - self.unit_reference, 0).sum())]
        total = 2 * excess[0] + 2 * excess[1] + excess[2] + 8 * worse[0] + 5 * worse[1]
        return (total, excess, worse)


def worst_per_shape(columns):
    worst, _ = sweep(columns, np.arange(BASES))
    return worst.max(axis=0)


OBJECTIVE = None


def walk_score(columns):
    return OBJECTIVE.score(columns)


def climb_walks(columns, objective, limit, rounds, jobs):
    """For one column at a time, take the value with the best walk score if it
    improves on the current one and raises no single-block worst load above
    limit, until a round over all columns improves nothing."""
    global OBJECTIVE
    OBJECTIVE = objective
    allowed = {}

    def keeps_blocks(trial):
        key = tuple(trial[:6])
        if key not in allowed:
            allowed[key] = bool((worst_per_shape(trial) <= limit).all())
        return allowed[key]

    best = objective.score(columns)
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        for round_index in range(rounds):
            print(f"walk climb round {round_index}: {best}", file=sys.stderr, flush=True)
            improved = False
            for bit in range(ROW_BITS):
                trials = [columns[:bit] + [value] + columns[bit + 1:] for value in range(1, BANKS)]
                scores = pool.map(walk_score, trials)
                for trial_score, trial in sorted(zip(scores, trials), key=lambda x: x[0][0]):
                    if trial_score[0] >= best[0]:
                        break
                    if bit >= 6 or keeps_blocks(trial):
                        columns, best, improved = trial, trial_score, True
                        break
            if not improved:
                break
    return columns


def report_walks(objective, walks, maps):
    """Planned lags per stride and the sweep lags, one column per map."""
    names = [name for name, _ in maps]
    parts = [objective.parts(columns)[:3] for _, columns in maps]
    for index, key in enumerate(objective.keys):
        if key[2] != 1:
            continue
        entry = walks[key]
        fetched = [sum(1 for w in port if w) for port in entry["commands"]]
        counted = [sum(1 for w in port if w) for port in entry["plan"]]
        print(f"{key[0]} {key[1]} {entry['shape']}: {len(entry['commands'][0])} steps a copy, "
              f"A and B blocks {fetched[0]} and {fetched[1]} fetched by the commands, "
              f"{counted[0]} and {counted[1]} as the plan counts them {entry['blocks']}")
    print("planned lag at base offset (0, 0), then the worst over the offsets, "
          "commands / plan counts, maps " + ", ".join(names))
    for shape in sorted({k[:2] for k in objective.keys}):
        print(f"  {shape[0]} {shape[1]}")
        for stride in STRIDES:
            index = objective.keys.index(shape + (stride,))
            cells = [f"{c[index, 0]:3d} {c[index].max():3d} / {p[index, 0]:3d} {p[index].max():3d}"
                     for c, p, _ in parts]
            print(f"    {stride:3d}   " + "     ".join(cells))
        for (c, p, _), name in zip(parts, names):
            rows = [objective.keys.index(shape + (s,)) for s in STRIDES]
            print(f"    {name}: strides with a lag above {LAG_ALLOWED}: commands "
                  f"{int((c[rows].max(axis=1) > LAG_ALLOWED).sum())}, plan "
                  f"{int((p[rows].max(axis=1) > LAG_ALLOWED).sum())}, total lag above "
                  f"{LAG_ALLOWED}: {int(np.maximum(c[rows] - LAG_ALLOWED, 0).sum())} and "
                  f"{int(np.maximum(p[rows] - LAG_ALLOWED, 0).sum())}")
    print("full-rate sweep lag over %d steps (A at 0, B at 0x2000), plain and transposed, maps %s"
          % (STRESS_STEPS, ", ".join(names)))
    for s_index, stride in enumerate(STRIDES):
        print(f"    {stride:3d}   " + "     ".join(f"{x[s_index, 0]:3d} {x[s_index, 1]:3d}"
                                                    for _, _, x in parts))
    for (_, _, x), name in zip(parts, names):
        print(f"    {name}: strides with a lag of at most {LAG_ALLOWED}: plain "
              f"{int((x[:, 0] <= LAG_ALLOWED).sum())}, transposed "
              f"{int((x[:, 1] <= LAG_ALLOWED).sum())}")


def write_package(rows, path):
    """Replace the HASH_MATRIX entries of the package with rows."""
    text = path.read_text()
    pattern = re.compile(r"(HASH_MATRIX\[HASH_BANK_BITS\] = '\{\n)(.*?)(\n  \};)", re.S)
    entries = ",\n".join(f"      11'h{r:03x}" for r in rows)
    updated, count = pattern.subn(lambda m: m.group(1) + entries + m.group(3), text)
    if count != 1:
        raise SystemExit(f"{path}: no HASH_MATRIX table found")
    path.write_text(updated)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--starts", type=int, default=24)
    parser.add_argument("--climb", type=int, default=6)
    parser.add_argument("--walk-rounds", type=int, default=12)
    parser.add_argument("--jobs", type=int, default=4, help="processes of the walk climb")
    parser.add_argument("--search-blocks", action="store_true",
                        help="run the single-block search again instead of starting from its result")
    parser.add_argument("--take-climb", action="store_true",
                        help="write the walk climb's matrix instead of the single-block one")
    parser.add_argument("--package", type=Path, default=PACKAGE,
                        help="package whose HASH_MATRIX is rewritten, or - for none")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    fold_worst = report("fold", FOLD, rng)
    for stride in (31, 33, 48):
        print(f"fold at stride {stride}: worst load {fold_worst[stride - 1].max()}")

    block = upper_columns(search(rng, args.starts, args.climb)) if args.search_blocks else SINGLE_BLOCK
    block_worst = report("single-block", block, rng)
    limit = block_worst.max(axis=0)

    walks = planned_walks()
    objective = Objective(walks, block)
    candidate = climb_walks(list(block), objective, limit, args.walk_rounds, args.jobs)
    report("candidate", candidate, rng)
    report_walks(objective, walks, [("single-block", block), ("candidate", candidate)])
    for name, columns in (("single-block", block), ("candidate", candidate)):
        total, excess, worse = objective.score(columns)
        print(f"{name}: walk score {total}, lag above {LAG_ALLOWED} (commands, plan, top-level "
              f"sweep) {excess}, lag above the single-block matrix (top-level, unit sweep) {worse}")
    print("candidate: SystemVerilog '{" + ", ".join(f"11'h{r:03x}" for r in as_rows(candidate))
          + "}")

    chosen = candidate if args.take_climb else block
    rows = as_rows(chosen)
    print("SystemVerilog: '{" + ", ".join(f"11'h{r:03x}" for r in rows) + "} (bank bit 0 first)")
    if str(args.package) != "-":
        write_package(rows, args.package)
    worst = worst_per_shape(chosen)
    return 0 if worst.max() < fold_worst.max() and (worst <= limit).all() else 1


if __name__ == "__main__":
    sys.exit(main())
