#!/usr/bin/env python3
"""Summarize test results: one line per test, then the pass and fail counts."""

import argparse
import pathlib
import re
import sys

FIGURE_NAME = re.compile(r"^[A-Za-z0-9_]+$")


def read_known(path):
    """Test name to (excused, reason), excused being "FAIL" or a set of figure names."""
    known = {}
    if not path.exists():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3:
            sys.exit(f"{path}:{number}: a known failure needs a name, what it excuses and a reason")
        name, excused, reason = words
        if name in known:
            sys.exit(f"{path}:{number}: {name} is listed twice")
        if excused != "FAIL":
            figures = excused.split(",")
            if not all(FIGURE_NAME.match(figure) for figure in figures):
                sys.exit(f"{path}:{number}: {excused!r} is neither FAIL nor a list of figures")
            excused = set(figures)
        known[name] = (excused, reason)
    return known


def read_result(path):
    """(verdict, missed figures) of a result file.

    A result is PASS, FAIL, or MISS with the figures that missed their targets in a run
    whose checks all passed. Anything else counts as FAIL.
    """
    if not path.exists():
        return "MISSING", []
    words = path.read_text().split()
    if words == ["PASS"] or words == ["FAIL"]:
        return words[0], []
    if len(words) > 1 and words[0] == "MISS" and all(FIGURE_NAME.match(word) for word in words[1:]):
        return "MISS", words[1:]
    return "FAIL", []


def judge(name, verdict, missed, known):
    """(status, line) of one test, status being pass, known or fail."""
    figures = ", ".join(missed)
    if name not in known:
        if verdict == "PASS":
            return "pass", f"PASS       {name}"
        if verdict == "MISS":
            return "fail", f"MISS       {name}  (missed {figures})"
        return "fail", f"{verdict:<10} {name}"

    excused, reason = known[name]
    if verdict == "PASS":
        return "fail", f"XPASS      {name}  (listed as known: {reason})"
    if verdict == "MISSING":
        return "fail", f"MISSING    {name}"
    if excused == "FAIL":
        if verdict == "FAIL":
            return "known", f"KNOWN-FAIL {name}  ({reason})"
        return "fail", f"MISS       {name}  (missed {figures}, listed only as failing outright)"
    if verdict == "FAIL":
        return "fail", (f"FAIL       {name}  (failed outright, listed only for "
                        f"{', '.join(sorted(excused))})")
    unlisted = [figure for figure in missed if figure not in excused]
    if unlisted:
        return "fail", f"MISS       {name}  (missed {', '.join(unlisted)}, not listed)"
    met = sorted(excused - set(missed))
    note = f"; met now: {', '.join(met)}" if met else ""
    return "known", f"KNOWN-FAIL {name}  (missed {figures}{note}; {reason})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("results", type=pathlib.Path, help="folder of NAME.result files")
    parser.add_argument("known", type=pathlib.Path,
                        help="known failures, NAME EXCUSED REASON a line")
    parser.add_argument("tests", nargs="*", help="every registered test")
    args = parser.parse_args()

    known = read_known(args.known)
    counts = {"pass": 0, "known": 0, "fail": 0}
    lines = []
    for name in args.tests:
        verdict, missed = read_result(args.results / f"{name}.result")
        status, line = judge(name, verdict, missed, known)
        counts[status] += 1
        lines.append(line)

    for name in sorted(set(known) - set(args.tests)):
        lines.append(f"UNKNOWN    {name}  (listed as known but not registered)")
        counts["fail"] += 1

    print("\n".join(lines))
    if not args.tests:
        print("no test is registered")
        counts["fail"] += 1
    print(f"{counts['known']} known failures")
    print(f"{counts['pass']} passed, {counts['fail']} failed")
    return 1 if counts["fail"] else 0


if __name__ == "__main__":
    sys.exit(main())
