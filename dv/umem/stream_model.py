#!/usr/bin/env python3
"""Cycle model of the unified-memory fetch path under two block streams.

Fetch A and B each ask for a new block every step, as in the stride sweeps.
Words wait in per-bank queues, every bank grants one word a cycle, and a
granted word lands in its port's assembly two cycles later, in a lane of its
column. The model prints the stall cycles of each stride so that queue depth,
lanes, arbitration order and block reuse can be compared before they are
built. It leaves out the writeback, DMA and vector ports.
"""

import argparse
import re
from collections import deque
from pathlib import Path

BANKS = 32
WORDS = 16
PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "umem" / "fnp_umem_pkg.sv"


def package_rows(path=PACKAGE):
    """Rows of HASH_MATRIX as the package gives them, bank bit 0 first."""
    table = re.search(r"HASH_MATRIX\[HASH_BANK_BITS\] = '\{(.*?)\};", path.read_text(), re.S)
    if table is None:
        raise SystemExit(f"{path}: no HASH_MATRIX table found")
    return [int(value, 16) for value in re.findall(r"11'h([0-9a-fA-F]+)", table.group(1))]


def bank_table(rows):
    table = []
    for row in range(2048):
        bank = 0
        for bit, mask in enumerate(rows):
            bank |= (bin(row & mask).count("1") & 1) << bit
        table.append(bank)
    return table


def block(addr, stride, rows_log2):
    per_row = WORDS >> rows_log2
    return [(addr + (w // per_row) * stride + w % per_row) & 0xFFFF for w in range(WORDS)]


def top_streams(stride, transposed, steps):
    """Operands at words 0 and 0x2000, 64 blocks walked again and again."""
    rows_log2 = 4 if transposed else 0
    step = 1 if transposed else stride
    return [[block(base + (k % 64) * step, stride, rows_log2) for k in range(steps)]
            for base in (0, 0x2000)]


def unit_streams(stride, rows_log2, count, offset):
    """The unit testbench's walk, rows first, operand B at word 16384 + offset."""
    segment = WORDS >> rows_log2
    columns = (stride + segment - 1) // segment
    return [[block(base + (k % columns) * segment + (k // columns) * (1 << rows_log2) * stride,
                   stride, rows_log2) for k in range(count)] for base in (0, 16384 + offset)]


def contiguous(words):
    return all(words[w] == words[0] + w for w in range(WORDS))


def run(streams, table, args, top):
    """Stall cycles: at the top, issue cycles beyond one a step with a credit
    window of args.credits blocks; in the unit, acceptance cycles beyond one a
    block with args.tags blocks outstanding."""
    count = len(streams[0])
    queues = [[deque() for _ in range(BANKS)] for _ in range(2)]
    remaining = [[0] * count for _ in range(2)]
    last = [[0] * count for _ in range(2)]
    done = [[None] * count for _ in range(2)]
    dispatch = [None, None]
    accepted = [0, 0]
    accept_time = [[0] * count for _ in range(2)]
    oldest = [0, 0]
    issue = []
    rr = [0] * BANKS
    cycle = 0
    while True:
        if top:
            k = len(issue)
            if k < count and all(done[p][k] is not None and done[p][k] + 1 <= cycle for p in (0, 1)):
                issue.append(cycle)
            if len(issue) == count:
                return issue[-1] - issue[0] + 1 - count
        elif accepted == [count, count]:
            return max(accept_time[p][-1] - accept_time[p][0] + 1 - count for p in (0, 1))

        # Lanes: per column the oldest heads win
        eligible = [set(), set()]
        for p in (0, 1):
            waiting = {}
            for b in range(BANKS):
                if queues[p][b]:
                    tag, word = queues[p][b][0]
                    waiting.setdefault(word, []).append((tag if args.order == "age" else b, b))
            for word, heads in waiting.items():
                heads.sort()
                if args.lane_bit >= 0:
                    for half in (0, 1):
                        mine = [h for h in heads if (h[1] >> args.lane_bit) & 1 == half]
                        eligible[p].update(b for _, b in mine[:1])
                    continue
                limit = len(heads) if args.lanes == 0 else args.lanes
                eligible[p].update(b for _, b in heads[:limit])

        # Banks: round-robin, or the older fetch head first
        for b in range(BANKS):
            if args.late_lanes:
                ports = [p for p in (0, 1) if queues[p][b]]
            else:
                ports = [p for p in (0, 1) if b in eligible[p]]
            if not ports:
                continue
            if len(ports) == 2 and args.order == "age":
                age = [queues[p][b][0][0] - oldest[p] for p in (0, 1)]
                ports = [0] if age[0] < age[1] else [1] if age[1] < age[0] else ports
            port = ports[0] if len(ports) == 1 else (rr[b] + 1) % 2
            if args.late_lanes and b not in eligible[port]:
                continue
            rr[b] = port
            tag, word = queues[port][b].popleft()
            remaining[port][tag] -= 1
            if remaining[port][tag] == 0:
                last[port][tag] = cycle

        # In-order completion, data four cycles after the last grant
        for p in (0, 1):
            while (oldest[p] < accepted[p] and remaining[p][oldest[p]] == 0
                   and (dispatch[p] is None or dispatch[p][0] != oldest[p])):
                done[p][oldest[p]] = last[p][oldest[p]] + 4
                oldest[p] += 1

        # Dispatch, up to args.ways words into one bank a cycle
        for p in (0, 1):
            if dispatch[p] is None:
                continue
            tag, pending = dispatch[p]
            pushed = {}
            left = []
            for bank, word in pending:
                n = pushed.get(bank, 0)
                blocked = any(b == bank for b, _ in left)
                if not blocked and n < args.ways and len(queues[p][bank]) + n < args.queue:
                    pushed[bank] = n + 1
                    queues[p][bank].append((tag, word))
                else:
                    left.append((bank, word))
            dispatch[p] = (tag, left) if left else None

        # Acceptance
        for p in (0, 1):
            k = accepted[p]
            if k >= count or dispatch[p] is not None or k - oldest[p] >= args.tags:
                continue
            if top and k >= args.credits and (len(issue) <= k - args.credits
                                              or issue[k - args.credits] + 2 > cycle):
                continue
            words = streams[p][k]
            reused = set()
            if args.reuse and k > 0 and contiguous(words) and contiguous(streams[p][k - 1]):
                distance = words[0] - streams[p][k - 1][0]
                if 0 < distance < WORDS:
                    reused = set(range(WORDS - distance))
            pending = [(table[(a >> 5) & 2047] ^ (a & 31), w) for w, a in enumerate(words)
                       if w not in reused]
            remaining[p][k] = len(pending)
            last[p][k] = cycle
            dispatch[p] = (k, pending) if pending else None
            accept_time[p][k] = cycle
            accepted[p] = k + 1
        cycle += 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--pattern", choices=("top", "unit"), default="top")
    parser.add_argument("--order", choices=("rr", "age"), default="age")
    parser.add_argument("--lanes", type=int, default=2, help="lanes a column, 0 for no limit")
    parser.add_argument("--reuse", type=int, default=1)
    parser.add_argument("--lane-bit", type=int, default=-1,
                        help="bank bit that picks the lane, -1 for any lane")
    parser.add_argument("--late-lanes", type=int, default=0,
                        help="1: a bank picks among queued heads and idles if its pick holds no lane")
    parser.add_argument("--queue", type=int, default=16)
    parser.add_argument("--ways", type=int, default=4)
    parser.add_argument("--tags", type=int, default=32)
    parser.add_argument("--credits", type=int, default=16)
    parser.add_argument("--steps", type=int, default=512)
    parser.add_argument("--offset", type=int, default=0)
    parser.add_argument("--strides", default="1,2,3,4,7,8,16,17,31,32,33,64")
    parser.add_argument("--matrix", help="rows of H in hex, bank bit 0 first (default: the package's)")
    args = parser.parse_args()
    rows = [int(r, 16) for r in args.matrix.split(",")] if args.matrix else package_rows()
    table = bank_table(rows)
    strides = [int(s) for s in args.strides.split(",")]
    total = 0
    worst = 0
    if args.pattern == "top":
        print("stride  plain  transposed  (stall cycles in %d steps)" % args.steps)
        for stride in strides:
            stalls = [run(top_streams(stride, t, args.steps), table, args, True) for t in (False, True)]
            total += sum(stalls)
            worst = max(worst, max(stalls))
            print("%6d  %5d  %10d" % (stride, stalls[0], stalls[1]))
    else:
        print("stride  R = 1 2 4 8 16  (stall cycles in 256 blocks)")
        for stride in strides:
            stalls = [run(unit_streams(stride, r, 256, args.offset), table, args, False)
                      for r in range(5)]
            total += sum(stalls)
            worst = max(worst, max(stalls))
            print("%6d  %s" % (stride, " ".join("%4d" % s for s in stalls)))
    print("total %d, worst %d" % (total, worst))


if __name__ == "__main__":
    main()
