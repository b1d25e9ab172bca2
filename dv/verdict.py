"""The simulation's own verdict, shared by the checkers that judge figures after a run."""

import re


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
