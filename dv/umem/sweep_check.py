#!/usr/bin/env python3
"""Judge the unified memory's stride sweep: stall cycles of each case against 3% of its blocks."""

import argparse
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
from verdict import simulation_verdict  # noqa: E402

# Stall target of the requirements, as a share of the fetch cycles of a case
STALL_MAX_PERCENT = 3

METRIC_LINE = re.compile(r"^METRIC (\S+) (\d+)\s*$")
CASE_LABEL = re.compile(r"^sweep_s\d+_r\d+_stall$")


def judge_sweep(log):
    """Names of the cases above the target, and the lines of the report."""
    metrics = {}
    for line in log.read_text(errors="replace").splitlines():
        if not line.startswith("METRIC"):
            continue
        match = METRIC_LINE.match(line)
        if not match:
            raise ValueError("unparsed line %r" % line)
        if match.group(1) in metrics:
            raise ValueError("%s printed twice" % match.group(1))
        metrics[match.group(1)] = int(match.group(2))

    blocks = metrics.get("sweep_blocks")
    expected = metrics.get("sweep_cases")
    cases = sorted(label for label in metrics if CASE_LABEL.match(label))
    if not blocks or expected is None:
        raise ValueError("the log has no sweep summary")
    if len(cases) != expected:
        raise ValueError("%d sweep cases in the log, %d expected" % (len(cases), expected))

    missed = []
    lines = []
    for label in cases:
        stall = metrics[label]
        if stall * 100 > STALL_MAX_PERCENT * blocks:
            missed.append(label)
            lines.append("%s  %d stall cycles in %d blocks  MISSED" % (label, stall, blocks))
    lines.append("%d cases, %d above %d%% of %d blocks" % (len(cases), len(missed),
                                                        STALL_MAX_PERCENT, blocks))
    return missed, lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", help="test name")
    parser.add_argument("--log", type=pathlib.Path, required=True, help="simulation log")
    parser.add_argument("--result", type=pathlib.Path, required=True,
                        help="result file, holding the simulation's own result")
    parser.add_argument("--fail-pattern", default="",
                        help="regular expression of the log lines that fail a simulation")
    args = parser.parse_args()

    # A crash below must not leave the simulation's PASS in place
    simulation = simulation_verdict(args.result, args.log, args.fail_pattern)
    args.result.parent.mkdir(parents=True, exist_ok=True)
    args.result.write_text("FAIL\n")

    # FAIL where the simulation failed or the sweep could not be read, else MISS with the
    # cases above the target
    lines = []
    missed = []
    failed = simulation != "PASS"
    try:
        missed, lines = judge_sweep(args.log)
    except (OSError, ValueError) as error:
        lines.append("%s: %s" % (args.name, error))
        failed = True
    lines.append("simulation: %s" % simulation)
    if failed:
        result = "FAIL"
    elif missed:
        result = "MISS " + " ".join(missed)
    else:
        result = "PASS"
    lines.append("%s %s%s" % (result.split()[0], args.name,
                              " (missed %s)" % ", ".join(missed) if missed else ""))
    sys.stdout.write("\n".join(lines) + "\n")
    args.result.parent.mkdir(parents=True, exist_ok=True)
    args.result.write_text(result + "\n")
    return 0 if result == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
