#!/usr/bin/env python3
"""Judge the vector unit's timed batches: cycles of each batch against its bound."""

import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
from verdict import judge_run  # noqa: E402

# batchN, or a name from the case file such as batch_quant_adamw_4
METRIC_LINE = re.compile(r"^METRIC (batch\w+?)_(cycles|bound) (\d+)\s*$")


def judge_batches(log):
    """Figures of the batches over their bound, and the lines of the report."""
    batches = {}
    for line in log.read_text(errors="replace").splitlines():
        if not line.startswith("METRIC"):
            continue
        match = METRIC_LINE.match(line)
        if not match:
            raise ValueError("unparsed line %r" % line)
        name, kind, value = match.group(1), match.group(2), int(match.group(3))
        if kind in batches.setdefault(name, {}):
            raise ValueError("%s_%s printed twice" % (name, kind))
        batches[name][kind] = value
    if not batches:
        raise ValueError("the log has no timed batch")

    missed = []
    lines = []
    # In the order of the run
    for name in batches:
        figures = batches[name]
        if set(figures) != {"cycles", "bound"}:
            raise ValueError("%s lacks its cycles or its bound" % name)
        over = figures["cycles"] > figures["bound"]
        if over:
            missed.append(name + "_cycles")
        lines.append("%s  %d cycles, bound %d%s" % (name, figures["cycles"], figures["bound"],
                                                   "  MISSED" if over else ""))
    return missed, lines


if __name__ == "__main__":
    sys.exit(judge_run(__doc__, judge_batches))
