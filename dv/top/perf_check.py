#!/usr/bin/env python3
"""Judge a performance case: its METRIC lines against the targets of the requirements."""

import argparse
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
from verdict import conclude, simulation_verdict  # noqa: E402

MACS_PER_CYCLE = 512

# Targets of the requirements, use cases 2, 3 and 5. They are never fitted to results.
UTILIZATION_MIN = 0.85
CONFLICT_MAX = 0.03
DMA_STALL_MAX = 0.05
ABORT_CYCLES_MAX = 2000

# Vector unit bound of the specification: a command of at least this many accesses,
# alone in the block, retires within FACTOR times its port-bound count plus FILL cycles
VECTOR_MIN_ACCESSES = 4096
VECTOR_FACTOR = 1.05
VECTOR_FILL = 200

TT_STEPS = ("F1", "F2", "F3", "B1", "B2", "B3", "B4", "B5", "B6")

METRIC_LINE = re.compile(r"^METRIC (\S+) (\d+)\s*$")


class CheckError(Exception):
    pass


def read_metrics(log):
    metrics = {}
    for line in log.read_text(errors="replace").splitlines():
        if not line.startswith("METRIC"):
            continue
        match = METRIC_LINE.match(line)
        if not match:
            raise CheckError("unparsed line in %s: %r" % (log, line))
        label, value = match.group(1), int(match.group(2))
        if label in metrics:
            raise CheckError("%s printed twice" % label)
        metrics[label] = value
    return metrics


def read_figures(path):
    figures = {}
    if not path.exists():
        return figures
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        label, value = line.split()
        # A plan's slot tiling is a name, every other figure a count
        figures[label] = int(value) if value.lstrip("-").isdigit() else value
    return figures


class Judge:
    """Rows of the report. Only rows with a target decide the result, and each of those
    names the figure that a known failure can excuse."""

    def __init__(self, metrics, figures):
        self.metrics = metrics
        self.figures = figures
        self.rows = []

    def value(self, label):
        if label in self.metrics:
            return self.metrics[label]
        if label in self.figures:
            return self.figures[label]
        raise CheckError("no figure %s in the log or perf.txt" % label)

    def ratio(self, numerator, denominator):
        bottom = self.value(denominator)
        if bottom == 0:
            raise CheckError("%s is zero" % denominator)
        return self.value(numerator) / bottom

    def info(self, name, text):
        self.rows.append((name, text, "", None, None))

    def at_least(self, figure, name, measured, target, text):
        self.rows.append((name, text, ">= %s" % target, measured >= target, figure))

    def below(self, figure, name, measured, target, text):
        self.rows.append((name, text, "< %s" % target, measured < target, figure))

    def at_most(self, figure, name, measured, target, text):
        self.rows.append((name, text, "<= %s" % target, measured <= target, figure))

    def missed(self):
        return [row[4] for row in self.rows if row[3] is False]

    # Shared groups of rows

    def window(self, label, judge_utilization=True, judged=()):
        """Utilization and the counters of one measured window, but for those judged apart."""
        cycles = self.value(label + "_cycles")
        macs = self.value(label + "_macs")
        utilization = macs / (MACS_PER_CYCLE * cycles)
        text = "%.4f (%d MACs, %d cycles)" % (utilization, macs, cycles)
        if judge_utilization:
            self.at_least(label + "_utilization", label + " utilization", utilization,
                          UTILIZATION_MIN, text)
        else:
            self.info(label + " utilization", text)
        busy = self.value(label + "_mac_busy")
        self.info(label + " MAC_BUSY/cycles", "%.4f (%d)" % (busy / cycles, busy))
        if busy:
            self.info(label + " MACs/(512 MAC_BUSY)", "%.4f" % (macs / (MACS_PER_CYCLE * busy)))
        for counter in ("conflict", "dma_stall"):
            if counter in judged:
                continue
            count = self.value("%s_%s" % (label, counter))
            self.info("%s %s/cycles" % (label, counter.upper()), "%.4f (%d)" % (count / cycles,
                                                                             count))


def check_dense(judge):
    judge.window("mk_kn")


def check_transpose(judge):
    judge.window("mk_kn", judge_utilization=False)
    judge.window("km_kn", judge_utilization=False)
    if judge.value("mk_kn_steps") != judge.value("km_kn_steps"):
        raise CheckError("the two contractions differ in steps")
    transposed = judge.value("mk_kn_cycles")
    plain = judge.value("km_kn_cycles")
    # Same cycles: the transposed fetch may take no more cycles than the plain one
    judge.at_most("k_last_cycles", "K-last/M-last cycles", transposed / plain, 1.0,
                  "%.4f (%d against %d)" % (transposed / plain, transposed, plain))


def check_stride(judge):
    labels = sorted({label[:-len("_cycles")] for label in judge.metrics
                     if label.endswith("_cycles") and label.startswith("stride")})
    if not labels:
        raise CheckError("no stride was measured")
    for label in labels:
        conflict = judge.value(label + "_conflict")
        cycles = judge.value(label + "_cycles")
        busy = judge.value(label + "_mac_busy")
        judge.below(label + "_conflict", label + " CONFLICT/cycles", conflict / cycles,
                    CONFLICT_MAX,
                    "%.4f (%d of %d, MAC_BUSY %d)" % (conflict / cycles, conflict, cycles, busy))
    for label in labels:
        if label.endswith("_transposed"):
            plain = label[:-len("_transposed")] + "_plain"
            if plain in labels:
                transposed_cycles = judge.value(label + "_cycles")
                plain_cycles = judge.value(plain + "_cycles")
                judge.info(label[:-len("_transposed")] + " transposed/plain cycles",
                           "%.4f (%d against %d)" % (transposed_cycles / plain_cycles,
                                                     transposed_cycles, plain_cycles))


PLAN_WINDOW = re.compile(r"^s(\d+)_(layer|dense)_(plain|transposed)$")


def check_stride_plan(judge):
    """CONFLICT over CYCLES of every window of a planned contraction, one row each."""
    labels = sorted({label[:-len("_cycles")] for label in judge.metrics
                     if PLAN_WINDOW.match(label[:-len("_cycles")])})
    if not labels:
        raise CheckError("no planned contraction was measured")
    for label in labels:
        conflict = judge.value(label + "_conflict")
        cycles = judge.value(label + "_cycles")
        busy = judge.value(label + "_mac_busy")
        if busy != judge.value(label + "_steps"):
            raise CheckError("%s: MAC_BUSY %d against %d compute steps" % (
                label, busy, judge.value(label + "_steps")))
        plan = "%d x %dx%dx%d, grid %dx%dx%d %s, rows %d/%d" % tuple(
            judge.value("%s_%s" % (label, name)) for name in (
                "copies", "M", "K", "N", "er", "ec", "ek", "slots", "a_block_rows",
                "b_block_rows"))
        judge.below(label + "_conflict", label + " CONFLICT/cycles", conflict / cycles,
                    CONFLICT_MAX,
                    "%.4f (%d of %d, MAC_BUSY %d, %.3f a step; %s)" % (
                        conflict / cycles, conflict, cycles, busy, conflict / busy, plan))


TRANSPOSE_RUN = re.compile(r"^(dense|s\d+)_(plain|transposed)$")


def check_transpose_contract(judge):
    """K-last against M-last, contraction by contraction, in two spans.

    Decode to retirement is the first window less its window of NOPs. The compute span runs
    from the second compute step to the last. Each is polled in two windows whose polls
    fall on alternate cycles, and the earlier reading is the cycle of the step.
    """
    runs = sorted({label[:-len("_cycles")] for label in judge.metrics
                   if TRANSPOSE_RUN.match(label[:-len("_cycles")])})
    keys = sorted({TRANSPOSE_RUN.match(label).group(1) for label in runs})
    if not keys:
        raise CheckError("no contraction was measured")
    for key in keys:
        plain, transposed = key + "_plain", key + "_transposed"
        if judge.value(plain + "_steps") != judge.value(transposed + "_steps"):
            raise CheckError("%s: the two layouts differ in compute steps" % key)
        spans = {}
        for label in (plain, transposed):
            decode = judge.value(label + "_cycles") - judge.value(label + "_nops_cycles")
            compute = (min(judge.value("%s_polled%d_last_step" % (label, phase))
                           for phase in (0, 1))
                       - min(judge.value("%s_polled%d_second_step" % (label, phase))
                             for phase in (0, 1)))
            spans[label] = (decode, compute)
            judge.info(label, "decode to retirement %d, compute steps %d in %d cycles, "
                       "CONFLICT %d" % (decode, judge.value(label + "_steps"), compute,
                                        judge.value(label + "_conflict")))
        for index, (figure, name) in enumerate((("decode", "decode to retirement"),
                                                 ("compute", "second to last step"))):
            difference = spans[transposed][index] - spans[plain][index]
            judge.at_most("%s_%s" % (key, figure), "%s %s, K-last less M-last" % (key, name),
                          difference, 0,
                          "%d (%d against %d)" % (difference, spans[transposed][index],
                                                  spans[plain][index]))


def check_stream(judge):
    judge.window("stream", judge_utilization=False, judged=("dma_stall",))
    stall = judge.value("stream_dma_stall")
    cycles = judge.value("stream_cycles")
    judge.at_most("stream_dma_stall", "stream DMA_STALL/cycles", stall / cycles, DMA_STALL_MAX,
                  "%.4f (%d of %d)" % (stall / cycles, stall, cycles))


def check_abort(judge):
    quiet = judge.value("abort_axi_quiet_cycles")
    judge.at_most("abort_axi_quiet", "abort to AXI quiet, cycles", quiet, ABORT_CYCLES_MAX,
                  str(quiet))
    done = judge.value("abort_done_cycles") - judge.value("abort_request_cycles")
    judge.at_most("abort_done", "abort to ABORT_DONE read, cycles", done, ABORT_CYCLES_MAX,
                  str(done))


def check_ttlayer(judge):
    """Utilization in the layer's own MACs, M x K x N summed over its steps.

    Products of padded lanes and products that a route repeats on several engines are
    not work of the layer, so they are left out. The count of every product of two
    present operands is shown beside it.
    """
    for label in ("forward", "backward"):
        judge.window(label, judge_utilization=False)
    total_cycles = total_macs = 0
    for label in ("forward", "backward"):
        cycles = judge.value(label + "_cycles")
        macs = judge.value(label + "_layer_macs")
        total_cycles += cycles
        total_macs += macs
        utilization = macs / (MACS_PER_CYCLE * cycles)
        judge.info(label + " layer utilization",
                   "%.4f (%d layer MACs, %d cycles)" % (utilization, macs, cycles))
    utilization = total_macs / (MACS_PER_CYCLE * total_cycles)
    judge.at_least("layer_utilization", "forward and backward layer utilization", utilization,
                   UTILIZATION_MIN,
                   "%.4f (%d layer MACs, %d cycles)" % (utilization, total_macs, total_cycles))

    # Steps measured one a window. Only the layer figure above has a target.
    empty = judge.value("empty_cycles")
    judge.info("empty window, cycles", str(empty))
    for step in TT_STEPS:
        cycles = judge.value(step + "_cycles")
        macs = judge.value(step + "_layer_macs")
        grid = "x".join(str(judge.value("%s_grid_%s" % (step, name))) for name in ("er", "ec",
                                                                                   "ek"))
        judge.info(step + " window utilization", "%.4f (%d layer MACs, %d cycles, grid %s)" % (
            macs / (MACS_PER_CYCLE * cycles), macs, cycles, grid))
        own = cycles - empty
        judge.info(step + " less empty window", "%.4f (%d cycles, %d MAC_BUSY)" % (
            macs / (MACS_PER_CYCLE * own) if own > 0 else 0.0, own,
            judge.value(step + "_mac_busy")))
        judge.info(step + " computed by the planning model", "%.4f (%d cycles)" % (
            macs / (MACS_PER_CYCLE * judge.value(step + "_computed_cycles")),
            judge.value(step + "_computed_cycles")))


def check_b2b(judge):
    """Idle cycles of the work that the second window adds to the first.

    The windows hold one command and three, so their difference is two commands without
    the fill and the drain of the pipeline. Engines busy in every one of those cycles add
    exactly as many cycles as MAC_BUSY counts, and MAC_BUSY counts every compute step.
    """
    judge.window("one", judge_utilization=False)
    judge.window("three", judge_utilization=False)
    cycles = judge.value("three_cycles") - judge.value("one_cycles")
    busy = judge.value("three_mac_busy") - judge.value("one_mac_busy")
    steps = judge.value("three_steps") - judge.value("one_steps")
    if steps <= 0:
        raise CheckError("the second window adds no compute step")
    judge.at_most("added_busy", "added MAC_BUSY less added compute steps", abs(busy - steps), 0,
                  "%d (%d against %d)" % (busy - steps, busy, steps))
    judge.at_most("added_idle", "added cycles less added MAC_BUSY", cycles - busy, 0,
                  "%d (%d cycles, %.4f busy)" % (cycles - busy, cycles, busy / cycles))


def check_vector(judge):
    """The VECTOR's window less the same window around a NOP.

    Both windows hold the counter clear, one fetch burst of the command and its barrier,
    and the barrier's interrupt, so the difference is the VECTOR's time from decode to
    retirement. That includes its few cycles from decode to issue, so the figure is an
    upper bound of the time from issue to retirement.
    """
    accesses = judge.value("vector_accesses")
    if accesses < VECTOR_MIN_ACCESSES:
        raise CheckError("the VECTOR has %d port accesses, fewer than %d"
                         % (accesses, VECTOR_MIN_ACCESSES))
    window = judge.value("vector_cycles")
    baseline = judge.value("baseline_cycles")
    cycles = window - baseline
    bound = round(VECTOR_FACTOR * accesses + VECTOR_FILL, 1)
    judge.info("VECTOR window, cycles", str(window))
    judge.info("NOP window, cycles", str(baseline))
    judge.info("port-bound count", str(accesses))
    judge.at_most("vector_cycles", "VECTOR issue to retirement, cycles", cycles, bound,
                  "%d (%.4f of the port-bound count)" % (cycles, cycles / accesses))


CHECKS = {
    "perf_dense": check_dense,
    "perf_transpose": check_transpose,
    "perf_stride": check_stride,
    "perf_stride_full": check_stride,
    "perf_stride_plan": check_stride_plan,
    "perf_stride_plan_full1": check_stride_plan,
    "perf_stride_plan_full2": check_stride_plan,
    "perf_stride_plan_full3": check_stride_plan,
    "perf_stride_plan_full4": check_stride_plan,
    "perf_transpose_contract": check_transpose_contract,
    "perf_stream": check_stream,
    "perf_abort": check_abort,
    "perf_ttlayer": check_ttlayer,
    "perf_b2b_os": check_b2b,
    "perf_b2b_ws": check_b2b,
    "perf_b2b_is": check_b2b,
    "perf_vector_adamw": check_vector,
    "perf_vector_quant": check_vector,
}


# Idle issue cycles at a mode change, from the interface specification, section
# "Engine modes": the first step of a new mode follows OS in the next cycle and WS or IS
# after 12 idle cycles, with the blocks fetched and the stationary operands preloaded.
IDLE_AFTER_OS = 0
IDLE_AFTER_STATIONARY = 12


def check_modes(judge):
    """Idle cycles that the mode changes OS to WS to IS to OS add to the second window.

    Both windows start with the same WS and IS preloads. The second then holds the first
    window's OS contraction, WS and IS compute on the preloaded slots and another OS
    contraction, so everything it adds is compute steps and mode changes.
    """
    judge.window("one", judge_utilization=False)
    judge.window("chain", judge_utilization=False)
    cycles = judge.value("chain_cycles") - judge.value("one_cycles")
    busy = judge.value("chain_mac_busy") - judge.value("one_mac_busy")
    steps = judge.value("chain_steps") - judge.value("one_steps")
    preload = judge.value("chain_preload_steps") - judge.value("one_preload_steps")
    if steps <= 0:
        raise CheckError("the second window adds no compute step")
    if preload != 0:
        raise CheckError("the two windows differ in preload steps")
    judge.at_most("added_busy", "added MAC_BUSY less added compute steps", abs(busy - steps), 0,
                  "%d (%d against %d)" % (busy - steps, busy, steps))
    target = IDLE_AFTER_OS + 2 * IDLE_AFTER_STATIONARY
    cost = cycles - busy
    judge.at_most("chain_idle", "mode changes OS to WS to IS to OS, idle cycles", cost, target,
                  "%d (%d added cycles, %d compute steps)" % (cost, cycles, busy))

    # The same windows with one stationary mode, whose changes the same rules give
    for mode in ("ws", "is"):
        judge.window(mode, judge_utilization=False)
        cycles = judge.value(mode + "_cycles") - judge.value("one_cycles")
        busy = judge.value(mode + "_mac_busy") - judge.value("one_mac_busy")
        steps = judge.value(mode + "_steps") - judge.value("one_steps")
        if busy != steps or judge.value(mode + "_preload_steps") != judge.value(
                "one_preload_steps"):
            raise CheckError("the %s window differs from the first in steps" % mode)
        judge.at_most(mode + "_idle", "mode changes OS to %s to OS, idle cycles" % mode.upper(),
                      cycles - busy, IDLE_AFTER_OS + IDLE_AFTER_STATIONARY,
                      "%d (%d added cycles, %d compute steps)" % (cycles - busy, cycles, busy))


CHECKS["perf_modes"] = check_modes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", choices=sorted(CHECKS))
    parser.add_argument("--case", type=pathlib.Path, required=True, help="case folder")
    parser.add_argument("--log", type=pathlib.Path, required=True, help="simulation log")
    parser.add_argument("--result", type=pathlib.Path, required=True,
                        help="result file, holding the simulation's own result")
    parser.add_argument("--fail-pattern", default="",
                        help="regular expression of the log lines that fail a simulation")
    parser.add_argument("--report", type=pathlib.Path, help="copy of the report")
    args = parser.parse_args()

    # A crash below must not leave the simulation's PASS in place
    simulation = simulation_verdict(args.result, args.log, args.fail_pattern)
    args.result.parent.mkdir(parents=True, exist_ok=True)
    args.result.write_text("FAIL\n")

    # FAIL where the simulation failed or its figures could not be read, else MISS with
    # the figures that missed their targets
    lines = []
    missed = []
    failed = simulation != "PASS"
    try:
        judge = Judge(read_metrics(args.log), read_figures(args.case / "perf.txt"))
        judge.log = args.log
        CHECKS[args.name](judge)
    except (CheckError, OSError, ValueError) as error:
        lines.append("%s: %s" % (args.name, error))
        failed = True
        judge = None
    if judge:
        if not judge.rows:
            lines.append("%s: no figure was judged" % args.name)
            failed = True
        else:
            width = max(len(row[0]) for row in judge.rows)
            for name, text, target, ok, figure in judge.rows:
                verdict = "" if ok is None else ("met" if ok else "MISSED")
                lines.append(("%-*s  %-40s %-10s %-6s %s" % (width, name, text, target, verdict,
                                                             figure or "")).rstrip())
            missed = judge.missed()
    result = conclude("top_" + args.name, lines, missed, failed, simulation)
    report = "\n".join(lines) + "\n"
    sys.stdout.write(report)
    if args.report:
        args.report.parent.mkdir(parents=True, exist_ok=True)
        args.report.write_text(report)
    args.result.parent.mkdir(parents=True, exist_ok=True)
    args.result.write_text(result + "\n")
    return 0 if result == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
