#!/usr/bin/env python3
"""Run every row of the mutant table against a copy of the tree.

A row is killed when its test fails after running. A build error, a line
that is gone and a wall-clock time-out are not kills. A testbench watchdog
ends a run as a failure, so it counts as a kill.
"""

import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

COLUMNS = ["id", "file", "line", "old", "new", "test"]


def table_lines(path):
    """Numbered data lines of a tab-separated table, without comments and its header."""
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if line.strip() and not line.startswith("#") and not line.startswith("id\t"):
            yield number, line


def read_rows(table):
    rows = []
    for number, line in table_lines(table):
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{table}:{number}: expected {len(COLUMNS)} tab-separated fields")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def apply(row, copy):
    """Replace the row's line in the copy; None when its line is gone."""
    path = copy / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1


def run_row(row, root, work, timeout):
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(root, copy, symlinks=True,
                    ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    applied = apply(row, copy)
    if applied is None:
        return "line gone"
    command = ["make", "--no-print-directory", "-C", str(copy), f"test-{row['test']}",
               f"TEST_TIMEOUT={timeout}"]
    log = copy / "mutant.log"
    try:
        with log.open("w") as output:
            subprocess.run(command, stdout=output, stderr=subprocess.STDOUT, timeout=timeout + 60,
                           check=False)
    except subprocess.TimeoutExpired:
        return "timeout"
    test_folder = copy / "build" / "test" / row["test"]
    result_file = copy / "build" / "results" / f"{row['test']}.result"
    outcome = (test_folder / "outcome").read_text().strip() if (test_folder / "outcome").exists() else ""
    result = result_file.read_text().strip() if result_file.exists() else ""
    if not result:
        return "no result"
    if outcome == "build":
        return "build error"
    if outcome == "timeout":
        return "timeout"
    return "killed" if result == "FAIL" else "survived"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    parser.add_argument("--root", type=pathlib.Path, required=True)
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=900, help="seconds a test may run")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--equivalent", type=pathlib.Path,
                        help="rows proved or waived as equivalent, which may survive")
    parser.add_argument("ids", nargs="*", help="rows to run (default: all)")
    args = parser.parse_args()

    if not args.table.exists():
        sys.exit(f"mutants: {args.table} does not exist")
    rows = read_rows(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no row to run")

    root = args.root.resolve()
    work = args.work.resolve()
    work.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_row(row, root, work, args.timeout), rows))

    counts = {}
    for row, verdict in zip(rows, verdicts):
        counts[verdict] = counts.get(verdict, 0) + 1
        print(f"{row['id']}\t{verdict}\t{row['file']}:{row['line']}\t{row['test']}")
    killed = counts.get("killed", 0)
    survived = counts.get("survived", 0)
    not_run = len(rows) - killed - survived
    print(f"{killed} killed, {survived} survived, {not_run} not run")
    equivalent = read_equivalent(args.equivalent) if args.equivalent else set()
    unexplained = [row["id"] for row, verdict in zip(rows, verdicts)
                   if verdict == "survived" and row["id"] not in equivalent]
    if unexplained:
        print("survivors with no test and no equivalence entry: " + " ".join(unexplained))
    return 0 if not_run == 0 and not unexplained else 1


def read_equivalent(path):
    """Ids listed in the equivalence table; the proofs themselves run separately."""
    return {line.split("\t")[0] for _, line in table_lines(path)}


if __name__ == "__main__":
    sys.exit(main())
