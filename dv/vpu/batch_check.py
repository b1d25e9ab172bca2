#!/usr/bin/env python3
"""Judge the vector unit's timed batches: cycles of each batch against its bound."""

import argparse
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
from verdict import simulation_verdict  # noqa: E402

METRIC_LINE = re.compile(r"^METRIC (batch\d+)_(cycles|bound) (\d+)\s*$")


def judge_batches(log):
    """Figures of the batches over their bound, and the lines of the report."""
    batches = {}
    for line in log.read_text(errors="replace").splitlines():
        if not line.startswith("METRIC"):
            continue
        match = METRIC_LINE.match(line)
        if not match:
            raise ValueError("unparsed line %r" % line)
        name, kind, value = match.group(1), match.group(2), int(match.group(3))
        if kind in batches.setdefault(name, {}):
            raise ValueError("%s_%s printed twice" % (name, kind))
        batches[name][kind] = value
    if not batches:
        raise ValueError("the log has no timed batch")

    missed = []
    lines = []
    for name in sorted(batches, key=lambda label: int(label[len("batch"):])):
        figures = batches[name]
        if set(figures) != {"cycles", "bound"}:
            raise ValueError("%s lacks its cycles or its bound" % name)
        over = figures["cycles"] > figures["bound"]
        if over:
            missed.append(name + "_cycles")
        lines.append("%s  %d cycles, bound %d%s" % (name, figures["cycles"], figures["bound"],
                                                   "  MISSED" if over else ""))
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

    lines = []
    missed = []
    failed = simulation != "PASS"
    try:
        missed, lines = judge_batches(args.log)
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
    args.result.write_text(result + "\n")
    return 0 if result == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
