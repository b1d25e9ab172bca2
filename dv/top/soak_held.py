#!/usr/bin/env python3
"""Count, from the vector-unit monitor's lines, how often soak runs held several VECTOR commands."""

import argparse
import pathlib
import re
import sys

TAKEN = re.compile(r"^VPUWATCH cycle (\d+): command (taken|done), (\d+) held")
START = re.compile(r"^VPUWATCH cycle (\d+): command (\d+) starts")
CLOSING = re.compile(r"^VPUWATCH \d+ aborts checked of \d+, at most (\d+) commands held")
READ = re.compile(r"^read (\d+) ")


class Counts:
    def __init__(self):
        self.runs = 0
        self.taken = 0
        self.taken_with = {2: 0, 4: 0, 8: 0}
        self.most = 0
        self.busy_cycles = 0
        self.shared_cycles = 0
        self.watched = 0
        self.started = 0
        self.ahead = 0
        self.passed = 0

    def add(self, case, log):
        """Counts of one run. Returns a problem, or None."""
        watch = case / "vpu_watch.txt"
        if not watch.exists():
            return "%s: no vpu_watch.txt" % case
        if not log.exists():
            return "%s: no log" % log
        watched = {int(m.group(1)) for m in map(READ.match, watch.read_text().splitlines()) if m}
        held, since, started, closing = 0, 0, set(), None
        for line in log.read_text(errors="replace").splitlines():
            match = TAKEN.match(line)
            if match:
                cycle, kind, count = int(match.group(1)), match.group(2), int(match.group(3))
                self.busy_cycles += (cycle - since) if held >= 1 else 0
                self.shared_cycles += (cycle - since) if held >= 2 else 0
                held, since = count, cycle
                if kind == "taken":
                    self.taken += 1
                    for least in self.taken_with:
                        self.taken_with[least] += count >= least
                continue
            match = START.match(line)
            if match:
                command = int(match.group(2))
                if any(older not in started for older in watched if older < command):
                    self.ahead += 1
                if any(younger > command for younger in started):
                    self.passed += 1
                started.add(command)
                continue
            match = CLOSING.match(line)
            if match:
                closing = int(match.group(1))
        if closing is None:
            return "%s: no closing line of the vector-unit monitor" % log
        if started != watched:
            return "%s: %d of %d watched commands seen starting" % (log, len(started),
                                                                     len(watched))
        self.runs += 1
        self.most = max(self.most, closing)
        self.watched += len(watched)
        self.started += len(started)
        return None

    def report(self, label):
        def share(part, whole):
            return "%d (%.0f %%)" % (part, 100.0 * part / whole if whole else 0.0)
        return ("%s: %d runs, %d VECTOR taken, joining at least 1, 3 and 7 others %s, %s and %s, "
                "at most %d held; %s of %d cycles with a command held had two or more; "
                "of %d watched commands %s started ahead of an older one and %s after a "
                "younger one"
                % (label, self.runs, self.taken, share(self.taken_with[2], self.taken),
                   share(self.taken_with[4], self.taken), share(self.taken_with[8], self.taken),
                   self.most, share(self.shared_cycles, self.busy_cycles), self.busy_cycles,
                   self.watched, share(self.ahead, self.watched),
                   share(self.passed, self.watched)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("label")
    parser.add_argument("runs", nargs="+", type=pathlib.Path,
                        help="case folder and simulation log, in pairs")
    args = parser.parse_args()
    if len(args.runs) % 2:
        parser.error("case folders and logs come in pairs")
    counts = Counts()
    problems = [counts.add(case, log) for case, log in zip(args.runs[0::2], args.runs[1::2])]
    problems = [problem for problem in problems if problem]
    for problem in problems:
        print("%s: %s" % (args.label, problem))
    print(counts.report(args.label))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
