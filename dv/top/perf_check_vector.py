#!/usr/bin/env python3
"""Judge perf_vector_b2b, perf_vector_alt and perf_vector_mix: eight VECTOR commands back
to back against their port-bound counts."""

import re
import sys

import perf_check
from perf_check import VECTOR_FACTOR, VECTOR_FILL, CheckError

B2B_COMMANDS = 8


def check_vector_b2b(judge):
    """The window of the eight VECTOR commands less a window around one NOP.

    Both windows hold the counter clear, the first fetch burst, the barrier and its
    interrupt, so the difference runs from the first VECTOR's decode to the last one's
    retirement, with any wait for the later fetch bursts in it. It is an upper bound of
    the time from the first issue. The model gives each command's port-bound count.
    """
    if judge.value("b2b_commands") != B2B_COMMANDS:
        raise CheckError("%d VECTOR commands measured, expected %d"
                         % (judge.value("b2b_commands"), B2B_COMMANDS))
    accesses = judge.value("b2b_accesses")
    window = judge.value("vector_cycles")
    baseline = judge.value("baseline_cycles")
    cycles = window - baseline
    bound = round(VECTOR_FACTOR * accesses + VECTOR_FILL, 1)
    judge.info("VECTOR window, cycles", str(window))
    judge.info("NOP window, cycles", str(baseline))
    judge.info("largest command, accesses", str(judge.value("b2b_largest")))
    judge.info("sum of port-bound counts", str(accesses))
    judge.at_most("b2b_cycles", "eight VECTOR commands, cycles", cycles, bound,
                  "%d (%.4f of the count, bound %s)" % (cycles, cycles / accesses, bound))


# Batches of perf_vector_alt, each of eight commands in which no two neighbours share an
# operation: four that alternate two operations and one of four operations
ALT_BATCHES = ("quant_adamw_4", "adamw_sgd_4", "sqrt_adamw_4", "quant_adamw_1",
               "mixed_sqrt_adamw")


def batch_figures(judge, label, baseline):
    """A batch's sum of port-bound counts, its window less the NOP window, and its bound."""
    if judge.value(label + "_commands") != B2B_COMMANDS:
        raise CheckError("%s: %d VECTOR commands measured, expected %d"
                         % (label, judge.value(label + "_commands"), B2B_COMMANDS))
    accesses = judge.value(label + "_accesses")
    cycles = judge.value(label + "_vector_cycles") - baseline
    return accesses, cycles, round(VECTOR_FACTOR * accesses + VECTOR_FILL, 1)


def check_vector_alt(judge):
    """Each batch's window less the window around one NOP, as in perf_vector_b2b, against
    1.05 times the batch's own sum of port-bound counts plus 200 cycles."""
    baseline = judge.value("baseline_cycles")
    judge.info("NOP window, cycles", str(baseline))
    for label in ALT_BATCHES:
        accesses, cycles, bound = batch_figures(judge, label, baseline)
        ops = str(judge.value(label + "_ops")).split("/")
        if any(a == b for a, b in zip(ops, ops[1:])):
            raise CheckError("%s: the operations do not alternate (%s)"
                             % (label, "/".join(ops)))
        judge.info(label + " operations", "/".join(ops))
        judge.info(label + " VECTOR window, cycles", str(judge.value(label + "_vector_cycles")))
        judge.info(label + " sum of port-bound counts", "%d (largest %d)"
                   % (accesses, judge.value(label + "_largest")))
        judge.at_most(label + "_cycles", label + ", eight VECTOR commands, cycles", cycles,
                      bound, "%d (%.4f of the count, bound %s)"
                      % (cycles, cycles / accesses, bound))


# Lines of the vector-unit monitor at the unit's command port
PORT_LINE = re.compile(r"^VPUWATCH cycle (\d+): command (taken|done), \d+ held\s*$")


def port_cycles(log, batches):
    """Per batch, the cycles from its first command taken by the vector unit to its last
    command done, from the monitor's lines. Every VECTOR of the case belongs to a batch."""
    taken, done = [], []
    for line in log.read_text(errors="replace").splitlines():
        if not line.startswith("VPUWATCH cycle"):
            continue
        match = PORT_LINE.match(line)
        if not match:
            continue
        (taken if match.group(2) == "taken" else done).append(int(match.group(1)))
    expected = B2B_COMMANDS * batches
    if len(taken) != expected or len(done) != expected:
        raise CheckError("the vector-unit monitor saw %d commands taken and %d done, expected %d"
                         % (len(taken), len(done), expected))
    return [done[first + B2B_COMMANDS - 1] - taken[first]
            for first in range(0, expected, B2B_COMMANDS)]


def check_vector_mix(judge):
    """Each batch of perf.txt's list, judged as in perf_vector_alt. The time at the vector
    unit's command port, from the monitor, and the least margin are information."""
    baseline = judge.value("baseline_cycles")
    judge.info("NOP window, cycles", str(baseline))
    labels = str(judge.value("batches")).split(",")
    at_port = port_cycles(judge.log, len(labels))
    least = None
    for label, port in zip(labels, at_port):
        accesses, cycles, bound = batch_figures(judge, label, baseline)
        judge.info(label + " operations", str(judge.value(label + "_ops")))
        judge.info(label + " at the unit's command port", "%d cycles, first taken to last done"
                   % port)
        judge.at_most(label + "_cycles", label + ", cycles", cycles, bound,
                      "%d (%d accesses, largest %d, margin %.1f)"
                      % (cycles, accesses, judge.value(label + "_largest"), bound - cycles))
        if least is None or bound - cycles < least[0]:
            least = (bound - cycles, label, cycles, bound)
    judge.info("batches", str(len(labels)))
    judge.info("least margin", "%.1f cycles (%s, %d against %s)" % least)


if __name__ == "__main__":
    perf_check.CHECKS["perf_vector_b2b"] = check_vector_b2b
    perf_check.CHECKS["perf_vector_alt"] = check_vector_alt
    perf_check.CHECKS["perf_vector_mix"] = check_vector_mix
    sys.exit(perf_check.main())
