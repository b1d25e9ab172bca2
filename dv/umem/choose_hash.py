#!/usr/bin/env python3
"""Choose the 5 x 11 XOR matrix H of the unified-memory bank map.

A word address W goes to row W[15:5] and bank W[4:0] ^ (H * W[15:5]) over
GF(2). Column j of H is the bank pattern that row bit j contributes. We score
every candidate over strides 1 to 64, block shapes of 1 to 16 rows and every
base modulo 1024, and print the sweep of the winner next to the plain fold.
"""

import argparse
import sys

import numpy as np

BANK_BITS = 5
ROW_BITS = 11
BANKS = 1 << BANK_BITS
BLOCK_WORDS = 16
STRIDES = range(1, 65)
ROWS_LOG2 = range(5)
BASES = 1024

# Plain fold W[4:0] ^ W[9:5] ^ W[14:10], for comparison
FOLD = [1 << (j % BANK_BITS) if j < 10 else 0 for j in range(ROW_BITS)]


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


def sweep(columns, bases):
    """Worst and mean block load per (stride, rows_log2)."""
    worst = np.zeros((len(STRIDES), len(ROWS_LOG2)), dtype=np.int32)
    mean = np.zeros_like(worst, dtype=np.float64)
    for s_index, stride in enumerate(STRIDES):
        for rows_log2 in ROWS_LOG2:
            loads = fast_max_load(distinct_banks(block_addresses(stride, rows_log2, bases), columns))
            worst[s_index, rows_log2] = loads.max()
            mean[s_index, rows_log2] = loads.mean()
    return worst, mean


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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--starts", type=int, default=24)
    parser.add_argument("--climb", type=int, default=6)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    fold_worst = report("fold", FOLD, rng)
    for stride in (31, 33, 48):
        print(f"fold at stride {stride}: worst load {fold_worst[stride - 1].max()}")

    chosen = upper_columns(search(rng, args.starts, args.climb))
    worst = report("chosen", chosen, rng)
    rows = as_rows(chosen)
    print("SystemVerilog: '{" + ", ".join(f"11'h{r:03x}" for r in rows) + "} (bank bit 0 first)")
    return 0 if worst.max() < fold_worst.max() else 1


if __name__ == "__main__":
    sys.exit(main())
