#!/usr/bin/env python3
"""Prove surviving mutant rows equivalent to the design, or print their waivers.

A proof row runs eqy with the sat strategy, for a mutant that is
combinationally equivalent once the registers are matched by name. A seqproof
row runs SymbiYosys on a miter of the design and the mutant, for a mutant that
changes some state but never an output after reset. A waiver row only prints
its reason.

In a seqproof row the top column may add parameter overrides (NAME=VALUE) that
shrink the module, differ=NAME,NAME for the registers the mutant may change,
engine=induction or engine=pdr, depth=N and timeout=SECONDS. Both copies start
with every flop at zero and reset low in the first cycle, and every input is
free after that. Every output and every named register outside differ is
asserted equal in every cycle, which hands the engine most of its invariant.
The row's assumptions and helper assertions go in env/ID.svh, which is
included into the miter and sees the inputs by their port names, `first` in
the first cycle, and each compared signal as gold_NAME and gate_NAME. A proof
still undecided when its time runs out fails.
"""

import argparse
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys

from run_mutants import NotLocated, apply, read_rows, table_lines

# The prefix adders of the package unroll inside per-word loops, past the
# reader's default limit of 4,000 iterations
EQY_TEMPLATE = """[gold]
read_slang -DFNP_RAM_GENERIC --unroll-limit=100000 {gold_files} --top {top}
prep -top {top}

[gate]
read_slang -DFNP_RAM_GENERIC --unroll-limit=100000 {gate_files} --top {top}
prep -top {top}

[strategy sat]
use sat
depth 5
"""

# One copy of the design, flattened, memories as flops, every flop starting at zero
SIDE_TEMPLATE = """read_slang -DFNP_RAM_GENERIC -DSYNTHESIS {params} {files} --top {top}
hierarchy -top {top}
proc
flatten
memory -nomap
memory_map
opt_clean
setundef -zero -init
{expose}rename {top} {side}
design -stash {side}
"""

MITER_TEMPLATE = """{gold}{gate}design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_outputs gold gate miter
hierarchy -top miter
opt_clean
write_rtlil miter.il
write_json miter.json
"""

SBY_TEMPLATE = """[options]
mode prove
depth {depth}
timeout {timeout}

[engines]
{engine}

[script]
read_rtlil miter.il
read_verilog -sv -formal seqproof.sv
prep -top seqproof

[files]
miter.il
seqproof.sv
{env}
"""

ENGINES = {
    "pdr": "abc pdr",
    "induction": "smtbmc yices",
}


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


def copy_sides(root, work, files, row):
    """Gold and gate copies of the sources under work; the mutant goes into gate."""
    if work.exists():
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        for source in files:
            target = work / side / source
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copyfile(root / source, target)
    return apply(row, work / "gate")


def prove_eqy(identifier, top, files, work):
    config = EQY_TEMPLATE.format(
        top=top,
        gold_files=" ".join(f"gold/{source}" for source in files),
        gate_files=" ".join(f"gate/{source}" for source in files))
    (work / f"{identifier}.eqy").write_text(config)
    result = subprocess.run([os.environ.get("EQY", "eqy"), "-f", f"{identifier}.eqy"], cwd=work,
                            capture_output=True, text=True, check=False)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return "proved equivalent"
    return f"not proved (log {work / 'eqy.log'})"


def miter_ports(work):
    """Inputs and outputs of the miter as (name, width); outputs keep their gold_ prefix."""
    design = json.loads((work / "miter.json").read_text())
    ports = design["modules"]["miter"]["ports"]
    inputs = [(name, len(port["bits"])) for name, port in ports.items()
              if port["direction"] == "input"]
    outputs = [(name, len(port["bits"])) for name, port in ports.items()
               if port["direction"] == "output" and name.startswith("gold_")]
    return inputs, outputs


def escape(name):
    """A Verilog identifier for any port name."""
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*", name) else f"\\{name} "


def plain(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


def wrapper(inputs, outputs, differ, reset, env):
    """Top of the proof: the miter, its start-up and the comparison of the two copies.

    Outputs and matched registers are asserted equal, except a register that
    the mutant may change. The environment sees every one of them as gold_NAME
    and gate_NAME.
    """
    names = [name[len("in_"):] for name, _ in inputs]
    clock = "i_clk" if "i_clk" in names else names[0]
    lines = ["module seqproof ("]
    lines.append(",\n".join(f"    input wire [{width - 1}:0] {name[len('in_'):]}"
                            for name, width in inputs))
    lines.append(");")
    lines.append("  reg first = 1'b1;")
    lines.append("")
    lines.append(f"  always @(posedge {clock}) first <= 1'b0;")
    lines.append("")
    compared = []
    for index, (name, width) in enumerate(outputs):
        signal = name[len("gold_"):]
        wires = (f"gold_{plain(signal)}", f"gate_{plain(signal)}")
        if signal not in differ:
            compared.append(wires)
        for wire in wires:
            lines.append(f"  wire [{width - 1}:0] {wire};")
        outputs[index] = (name, wires)
    lines.append("")
    lines.append("  miter u_miter (")
    connections = [f"      .{escape(name)}({name[len('in_'):]})" for name, _ in inputs]
    for name, (gold, gate) in outputs:
        signal = name[len("gold_"):]
        connections.append(f"      .{escape('gold_' + signal)}({gold})")
        connections.append(f"      .{escape('gate_' + signal)}({gate})")
    connections.append("      .trigger()")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append("  always @* begin")
    lines.append(f"    if (first) assume (!{reset});")
    for gold, gate in compared:
        lines.append(f"    assert ({gold} == {gate});")
    lines.append("  end")
    if env:
        lines.append("")
        lines.append(f"`include \"{env}\"")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def prove_seq(identifier, top_spec, files, work, env_dir, timeout, engine):
    top, *options = top_spec.split()
    params = []
    differ = []
    depth = 8
    for option in options:
        key, _, value = option.partition("=")
        if key == "timeout":
            timeout = int(value)
        elif key == "engine":
            engine = value
        elif key == "depth":
            depth = int(value)
        elif key == "differ":
            differ = [name for name in value.split(",") if name]
        else:
            params.append(f"-G {option}")
    if engine not in ENGINES:
        return f"not proved: unknown engine '{engine}'"

    # Named registers become outputs, so that the miter compares them too
    expose = "expose -dff w:* w:$* %d\n"
    sides = {side: SIDE_TEMPLATE.format(params=" ".join(params), top=top, side=side, expose=expose,
                                        files=" ".join(f"{side}/{source}" for source in files))
             for side in ("gold", "gate")}
    (work / "miter.ys").write_text(MITER_TEMPLATE.format(**sides))
    yosys = os.environ.get("YOSYS", "yosys")
    result = subprocess.run([yosys, "-q", "-l", "miter.log", "miter.ys"], cwd=work,
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        return f"miter not built (log {work / 'miter.log'})"
    inputs, outputs = miter_ports(work)
    signals = {name[len("gold_"):] for name, _ in outputs}
    missing = [name for name in differ if name not in signals]
    if missing:
        return "not proved: no register " + ", ".join(missing)
    if "in_i_rst_n" not in {name for name, _ in inputs}:
        return "not proved: the module has no i_rst_n input"

    env_file = env_dir / f"{identifier}.svh"
    env = ""
    if env_file.exists():
        shutil.copyfile(env_file, work / env_file.name)
        env = env_file.name
    (work / "seqproof.sv").write_text(wrapper(inputs, outputs, differ, "i_rst_n", env))
    (work / "seqproof.sby").write_text(SBY_TEMPLATE.format(
        depth=depth, timeout=timeout, engine=ENGINES[engine], env=env))
    sby = os.environ.get("SBY", "sby")
    try:
        result = subprocess.run([sby, "-f", "seqproof.sby"], cwd=work, capture_output=True,
                                text=True, timeout=timeout + 120, check=False)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout.decode() if isinstance(expired.stdout, bytes) else ""
        output += "\nwall-clock limit reached\n"
    (work / "sby.log").write_text(output)
    if "DONE (PASS" in output:
        return f"proved equivalent (sequential, {ENGINES[engine]})"
    if "DONE (FAIL" in output:
        return f"not proved: counterexample in {work / 'seqproof'}"
    return f"undecided within {timeout} s (log {work / 'sby.log'})"


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    parser.add_argument("--equivalent", type=pathlib.Path, required=True)
    parser.add_argument("--root", type=pathlib.Path, required=True)
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--seq-timeout", type=int, default=600,
                        help="seconds a sequential proof may take")
    parser.add_argument("--seq-engine", choices=sorted(ENGINES), default="pdr")
    parser.add_argument("ids", nargs="*", help="rows to prove (default: all)")
    args = parser.parse_args()

    root = args.root.resolve()
    work_root = args.work.resolve()
    env_dir = args.equivalent.resolve().parent / "env"
    rows = {row["id"]: row for row in read_rows(args.table)}
    status = 0
    for _, line in table_lines(args.equivalent):
        identifier, kind, top, filelist, reason = line.split("\t")
        if args.ids and identifier not in args.ids:
            continue
        if kind == "waiver":
            print(f"{identifier}\twaived\t{reason}")
            continue
        if kind not in ("proof", "seqproof"):
            print(f"{identifier}\tunknown kind '{kind}'")
            status = 1
            continue
        if identifier not in rows:
            print(f"{identifier}\tno such row in {args.table.name}")
            status = 1
            continue
        work = work_root / identifier
        files = list_files(root, filelist)
        try:
            number = copy_sides(root, work, files, rows[identifier])
        except NotLocated as error:
            print(f"{identifier}\tnot located: {error}")
            status = 1
            continue
        if number != int(rows[identifier]["line"]):
            print(f"{identifier}\tapplied at line {number}, table says {rows[identifier]['line']}")
        if kind == "proof":
            verdict = prove_eqy(identifier, top, files, work)
        else:
            verdict = prove_seq(identifier, top, files, work, env_dir, args.seq_timeout,
                                args.seq_engine)
        print(f"{identifier}\t{verdict}")
        if not verdict.startswith("proved"):
            status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
