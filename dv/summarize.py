#!/usr/bin/env python3
"""Summarize test results: one line per test, then the pass and fail counts."""

import argparse
import pathlib
import sys


def read_known(path):
    known = {}
    if not path.exists():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"{path}:{number}: known failure {name} has no reason")
        known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("results", type=pathlib.Path, help="folder of NAME.result files")
    parser.add_argument("known", type=pathlib.Path, help="known failures, NAME REASON a line")
    parser.add_argument("tests", nargs="*", help="every registered test")
    args = parser.parse_args()

    known = read_known(args.known)
    passed = failed = known_failed = 0
    lines = []
    for name in args.tests:
        result_file = args.results / f"{name}.result"
        result = result_file.read_text().strip() if result_file.exists() else "MISSING"
        if result not in ("PASS", "FAIL", "MISSING"):
            result = "FAIL"
        if name in known:
            if result == "PASS":
                lines.append(f"XPASS      {name}  (listed as known: {known[name]})")
                failed += 1
            elif result == "FAIL":
                lines.append(f"KNOWN-FAIL {name}  ({known[name]})")
                known_failed += 1
            else:
                lines.append(f"MISSING    {name}")
                failed += 1
        elif result == "PASS":
            lines.append(f"PASS       {name}")
            passed += 1
        else:
            lines.append(f"{result:<10} {name}")
            failed += 1

    for name in sorted(set(known) - set(args.tests)):
        lines.append(f"UNKNOWN    {name}  (listed as known but not registered)")
        failed += 1

    print("\n".join(lines))
    if not args.tests:
        print("no test is registered")
        failed += 1
    print(f"{known_failed} known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
