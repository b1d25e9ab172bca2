"""The simulation's own verdict, shared by the checkers that judge figures after a run."""

import argparse
import pathlib
import re
import sys


def simulation_verdict(result, log, fail_pattern):
    """PASS, or what made the simulation fail: its own result and its log."""
    if not result.exists():
        return "no result file %s" % result
    verdict = result.read_text().strip()
    if verdict != "PASS":
        return "result %s" % (verdict or "empty")
    if not log.exists():
        return "no log %s" % log
    text = log.read_text(errors="replace").splitlines()
    if not any("TEST PASSED" in line for line in text):
        return "no TEST PASSED in the log"
    for line in text:
        if "TEST FAILED" in line:
            return "the log reports: %s" % line.strip()
    if fail_pattern:
        failing = re.compile(fail_pattern)
        for line in text:
            if failing.search(line):
                return "the log reports: %s" % line.strip()
    return "PASS"


def judge_run(description, judge):
    """Command line of a checker that judges a simulation log's figures with judge(log),
    which gives (missed figures, report lines). Writes FAIL where the simulation failed or
    its figures could not be read, else MISS with the missed figures, else PASS."""
    parser = argparse.ArgumentParser(description=description)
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
        missed, lines = judge(args.log)
    except (OSError, ValueError) as error:
        lines.append("%s: %s" % (args.name, error))
        failed = True
    result = conclude(args.name, lines, missed, failed, simulation)
    sys.stdout.write("\n".join(lines) + "\n")
    args.result.write_text(result + "\n")
    return 0 if result == "PASS" else 1


def conclude(label, lines, missed, failed, simulation):
    """The result word of a judged run, FAIL, MISS with the missed figures or PASS, with the
    closing lines of its report appended to lines."""
    lines.append("simulation: %s" % simulation)
    if failed:
        result = "FAIL"
    elif missed:
        result = "MISS " + " ".join(missed)
    else:
        result = "PASS"
    lines.append("%s %s%s" % (result.split()[0], label,
                              " (missed %s)" % ", ".join(missed) if missed else ""))
    return result
