#!/usr/bin/env python3
"""Run every row of the mutant table against a copy of the tree.

A row is killed when its test fails after running, or misses a figure that its
known-failure line does not excuse. A build error, a row that
cannot be located and a wall-clock time-out are not kills. A testbench
watchdog ends a run as a failure, so it counts as a kill.

A row's old text is a whole source line without its indent. It is looked for
at the row's line first. When other edits moved it, the one line of the file
that holds exactly that text is taken instead and its new number printed. Old
text that is gone or that occurs on more than one line stops the row.
"""

import argparse
import concurrent.futures
import os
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
        row = dict(zip(COLUMNS, fields))
        if not row["line"].isdigit():
            sys.exit(f"{table}:{number}: line column '{row['line']}' is not a number")
        rows.append(row)
    return rows


class NotLocated(Exception):
    """The row's old text is not at one place of its file."""


def locate(row, root):
    """Line number (from 1) of the row's old text in the file under root."""
    path = root / row["file"]
    if not path.exists():
        raise NotLocated(f"{row['file']} does not exist")
    lines = path.read_text().splitlines()
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index + 1
    matches = [number for number, text in enumerate(lines, start=1) if text.strip() == row["old"]]
    if not matches:
        raise NotLocated(f"old text not found in {row['file']}")
    if len(matches) > 1:
        places = ", ".join(str(number) for number in matches)
        raise NotLocated(f"old text occurs on lines {places} of {row['file']}, "
                         f"none of them line {row['line']}")
    return matches[0]


def apply(row, root):
    """Replace the row's line under root, keeping its indent; returns the line number."""
    number = locate(row, root)
    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[number - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return number


def run_row(row, root, work, timeout):
    """Verdict and the line the row was applied at."""
    try:
        number = locate(row, root)
    except NotLocated as error:
        return f"not located: {error}", None
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(root, copy, symlinks=True,
                    ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    try:
        number = apply(row, copy)
    except NotLocated as error:
        return f"not located: {error} (in the copy)", None
    # The copy builds into its own folder. Variables given to an outer make
    # would reach this one through MAKEFLAGS and send it to the outer build.
    command = ["make", "--no-print-directory", "-C", str(copy), f"test-{row['test']}",
               f"BUILD={copy / 'build'}", "JOBS=1", f"TEST_TIMEOUT={timeout}"]
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    log = copy / "mutant.log"
    try:
        with log.open("w") as output:
            subprocess.run(command, stdout=output, stderr=subprocess.STDOUT, timeout=timeout + 60,
                           env=environment, check=False)
    except subprocess.TimeoutExpired:
        shutil.rmtree(copy / "build", ignore_errors=True)
        return "timeout", number
    test_folder = copy / "build" / "test" / row["test"]
    result_file = copy / "build" / "results" / f"{row['test']}.result"
    outcome = (test_folder / "outcome").read_text().strip() if (test_folder / "outcome").exists() else ""
    result = result_file.read_text().strip() if result_file.exists() else ""
    # The copy's build is large and no longer needed: keep the test's log
    # beside mutant.log and remove the rest.
    if (test_folder / "sim.log").exists():
        shutil.copyfile(test_folder / "sim.log", copy / "sim.log")
    shutil.rmtree(copy / "build", ignore_errors=True)
    if not result:
        return "no result", number
    if outcome == "build":
        return "build error", number
    if outcome == "timeout":
        return "timeout", number
    return ("killed" if result == "FAIL" or missed_unlisted(root, row["test"], result)
            else "survived"), number


def missed_unlisted(root, test, result):
    """True where a MISS result names a figure that the test's known-failure line
    does not excuse, which make test counts as a failure."""
    words = result.split()
    if len(words) < 2 or words[0] != "MISS":
        return False
    sys.path.insert(0, str(root / "dv"))
    try:
        import summarize
    finally:
        sys.path.pop(0)
    excused, _ = summarize.read_known(root / "dv" / "known_failures.txt").get(test, (set(), ""))
    return excused != "FAIL" and any(figure not in excused for figure in words[1:])


def check(rows, root, table=None):
    """Locate every row in the tree and print moved and lost rows.

    With a table, the line column of every moved row is rewritten in it.
    """
    moved = {}
    lost = 0
    for row in rows:
        try:
            number = locate(row, root)
        except NotLocated as error:
            print(f"{row['id']}\tnot located\t{error}")
            lost += 1
            continue
        if number != int(row["line"]):
            print(f"{row['id']}\tmoved\t{row['file']}\t{row['line']} -> {number}")
            moved[row["id"]] = number
    print(f"{len(rows)} rows, {len(moved)} moved, {lost} not located")
    if table is not None and moved:
        lines = table.read_text().splitlines(keepends=True)
        for index, line in enumerate(lines):
            fields = line.rstrip("\n").split("\t")
            if not line.startswith("#") and fields[0] in moved and len(fields) == len(COLUMNS):
                fields[COLUMNS.index("line")] = str(moved[fields[0]])
                lines[index] = "\t".join(fields) + "\n"
        table.write_text("".join(lines))
        print(f"line column updated in {table}")
    return 1 if lost else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    parser.add_argument("--root", type=pathlib.Path, required=True)
    parser.add_argument("--work", type=pathlib.Path,
                        help="folder for the copies of the tree (not needed with --check)")
    parser.add_argument("--timeout", type=int, default=900, help="seconds a test may run")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--equivalent", type=pathlib.Path,
                        help="rows proved or waived as equivalent, which may survive")
    parser.add_argument("--check", action="store_true",
                        help="only locate every row in the tree and print the lines that moved")
    parser.add_argument("--update", action="store_true",
                        help="with --check, write the new line of every moved row into the table")
    parser.add_argument("ids", nargs="*", help="rows to run (default: all)")
    args = parser.parse_args()

    if not args.table.exists():
        sys.exit(f"mutants: {args.table} does not exist")
    rows = read_rows(args.table)
    if args.ids:
        unknown = sorted(set(args.ids) - {row["id"] for row in rows})
        if unknown:
            sys.exit("mutants: no such row: " + " ".join(unknown))
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no row to run")

    root = args.root.resolve()
    if args.check:
        return check(rows, root, args.table if args.update else None)
    if args.update:
        sys.exit("mutants: --update goes with --check")
    if args.work is None:
        sys.exit("mutants: --work is needed to run rows")

    work = args.work.resolve()
    work.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_row(row, root, work, args.timeout), rows))

    counts = {}
    for row, (verdict, number) in zip(rows, results):
        counts[verdict] = counts.get(verdict, 0) + 1
        place = f"{row['file']}:{number if number else row['line']}"
        if number and number != int(row["line"]):
            place += f" (table says {row['line']})"
        print(f"{row['id']}\t{verdict}\t{place}\t{row['test']}")
    killed = counts.get("killed", 0)
    survived = counts.get("survived", 0)
    not_run = len(rows) - killed - survived
    print(f"{killed} killed, {survived} survived, {not_run} not run")
    equivalent = read_equivalent(args.equivalent) if args.equivalent else set()
    unexplained = [row["id"] for row, (verdict, _) in zip(rows, results)
                   if verdict == "survived" and row["id"] not in equivalent]
    if unexplained:
        print("survivors with no test and no equivalence entry: " + " ".join(unexplained))
    return 0 if not_run == 0 and not unexplained else 1


def read_equivalent(path):
    """Ids listed in the equivalence table; the proofs themselves run separately."""
    return {line.split("\t")[0] for _, line in table_lines(path)}


if __name__ == "__main__":
    sys.exit(main())
