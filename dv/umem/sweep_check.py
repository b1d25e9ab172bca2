#!/usr/bin/env python3
"""Judge the unified memory's stride sweep: stall cycles of each case against 3% of its blocks."""

import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
from verdict import judge_run  # noqa: E402

# Stall target of the requirements, as a share of the fetch cycles of a case
STALL_MAX_PERCENT = 3

METRIC_LINE = re.compile(r"^METRIC (\S+) (\d+)\s*$")
CASE_LABEL = re.compile(r"^sweep_s\d+_r\d+_stall$")


def judge_sweep(log):
    """Names of the cases above the target, and the lines of the report."""
    metrics = {}
    for line in log.read_text(errors="replace").splitlines():
        if not line.startswith("METRIC"):
            continue
        match = METRIC_LINE.match(line)
        if not match:
            raise ValueError("unparsed line %r" % line)
        if match.group(1) in metrics:
            raise ValueError("%s printed twice" % match.group(1))
        metrics[match.group(1)] = int(match.group(2))

    blocks = metrics.get("sweep_blocks")
    expected = metrics.get("sweep_cases")
    cases = sorted(label for label in metrics if CASE_LABEL.match(label))
    if not blocks or expected is None:
        raise ValueError("the log has no sweep summary")
    if len(cases) != expected:
        raise ValueError("%d sweep cases in the log, %d expected" % (len(cases), expected))

    missed = []
    lines = []
    for label in cases:
        stall = metrics[label]
        if stall * 100 > STALL_MAX_PERCENT * blocks:
            missed.append(label)
            lines.append("%s  %d stall cycles in %d blocks  MISSED" % (label, stall, blocks))
    lines.append("%d cases, %d above %d%% of %d blocks" % (len(cases), len(missed),
                                                        STALL_MAX_PERCENT, blocks))
    return missed, lines


if __name__ == "__main__":
    sys.exit(judge_run(__doc__, judge_sweep))
