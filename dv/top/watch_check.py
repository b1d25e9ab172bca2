#!/usr/bin/env python3
"""Fail a case whose burst or vector-unit monitor was switched on but left no report."""

import argparse
import pathlib
import re
import sys

BURST_REPORT = re.compile(r"^BURSTWATCH (\d+) write and (\d+) read bursts, (\d+) fetches, "
                          r"(\d+) expected, (\d+) differ")
VPU_REPORT = re.compile(r"^VPUWATCH (\d+) aborts checked of (\d+)")


def check(case, log):
    """Problems found, an empty list when every monitor that the case asks for reported."""
    text = log.read_text(errors="replace").splitlines() if log.exists() else None
    if text is None:
        return ["no log %s" % log]
    problems = []
    if (case / "bursts.txt").exists():
        reports = [BURST_REPORT.match(line) for line in text]
        reports = [match for match in reports if match]
        if len(reports) != 1:
            problems.append("%d burst monitor reports, expected one" % len(reports))
        elif int(reports[0].group(5)) != 0:
            problems.append("%s bursts differ from the specification" % reports[0].group(5))
    if (case / "vpu_watch.txt").exists():
        reports = [VPU_REPORT.match(line) for line in text]
        reports = [match for match in reports if match]
        if len(reports) != 1:
            problems.append("%d vector-unit monitor reports, expected one" % len(reports))
        elif reports[0].group(1) != reports[0].group(2):
            problems.append("%s aborts checked in the vector unit, expected %s"
                            % (reports[0].group(1), reports[0].group(2)))
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name")
    parser.add_argument("--case", type=pathlib.Path, required=True, help="case folder")
    parser.add_argument("--log", type=pathlib.Path, required=True, help="simulation log")
    parser.add_argument("--result", type=pathlib.Path, required=True,
                        help="result file, holding the simulation's own result")
    args = parser.parse_args()

    simulation = args.result.read_text().strip() if args.result.exists() else "MISSING"
    problems = check(args.case, args.log)
    for problem in problems:
        print("%s: %s" % (args.name, problem))
    result = "PASS" if simulation == "PASS" and not problems else "FAIL"
    print("%s %s (simulation %s, monitors %s)" % (result, args.name, simulation,
                                                  "reported" if not problems else "failed"))
    args.result.parent.mkdir(parents=True, exist_ok=True)
    args.result.write_text(result + "\n")
    return 0 if result == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
