#!/usr/bin/env python3
"""Prove surviving mutant rows equivalent to the design with eqy."""

import argparse
import os
import pathlib
import shutil
import subprocess
import sys

from run_mutants import apply, read_rows, table_lines

EQY_TEMPLATE = """[gold]
read_slang -DFNP_RAM_GENERIC {gold_files} --top {top}
prep -top {top}

[gate]
read_slang -DFNP_RAM_GENERIC {gate_files} --top {top}
prep -top {top}

[strategy sat]
use sat
depth 5
"""


def list_files(root, filelist):
    """Source files of a .f list and of the common library, in order."""
    files = []
    for name in ("rtl/common/common.f", filelist):
        path = root / name
        for line in path.read_text().splitlines():
            line = line.split("//")[0].strip()
            if line:
                files.append((path.parent / line).relative_to(root))
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    parser.add_argument("--equivalent", type=pathlib.Path, required=True)
    parser.add_argument("--root", type=pathlib.Path, required=True)
    parser.add_argument("--work", type=pathlib.Path, required=True)
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_rows(args.table)}
    status = 0
    for _, line in table_lines(args.equivalent):
        identifier, kind, top, filelist, reason = line.split("\t")
        if kind == "waiver":
            print(f"{identifier}\twaived\t{reason}")
            continue
        work = args.work / identifier
        if work.exists():
            shutil.rmtree(work)
        files = list_files(args.root, filelist)
        for side in ("gold", "gate"):
            for source in files:
                target = work / side / source
                target.parent.mkdir(parents=True, exist_ok=True)
                shutil.copyfile(args.root / source, target)
        if apply(rows[identifier], work / "gate") is None:
            print(f"{identifier}\tline gone")
            status = 1
            continue
        config = EQY_TEMPLATE.format(
            top=top,
            gold_files=" ".join(f"gold/{source}" for source in files),
            gate_files=" ".join(f"gate/{source}" for source in files))
        (work / f"{identifier}.eqy").write_text(config)
        result = subprocess.run([os.environ.get("EQY", "eqy"), "-f", f"{identifier}.eqy"], cwd=work,
                                capture_output=True, text=True)
        (work / "eqy.log").write_text(result.stdout + result.stderr)
        if result.returncode == 0 and "DONE (PASS" in result.stdout:
            print(f"{identifier}\tproved equivalent")
        else:
            print(f"{identifier}\tnot proved (log {work / 'eqy.log'})")
            status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
