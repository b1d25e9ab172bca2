"""Expectations of the testbench monitors: DMA bursts as the specification cuts them, and the
state of the vector unit that an abort must find."""

import os

import fnp_model as fm
import fnp_vector
from fnp_case import Session

BEAT_BYTES = 32
ADDRESS_MASK = (1 << 40) - 1
READ_BOUNDARY = 512
WRITE_BOUNDARY = 1024
ROWS_PER_BURST = 32


def runs(d):
    """Rows of one command grouped into runs, each a list of (first byte, length)."""
    result = []
    previous_end = None
    for address, _ in fm.dma_rows(d.dram, d.umem, d.row_bytes, d.counts, d.umem_strides,
                                  d.dram_strides):
        if previous_end is not None and address == previous_end:
            result[-1].append((address, d.row_bytes))
        else:
            result.append([(address, d.row_bytes)])
        previous_end = (address + d.row_bytes) & ADDRESS_MASK
    return result


def cut_run(rows, boundary):
    """(address, beats) of the bursts of one run."""
    bursts = []
    first_beat = rows[0][0] // BEAT_BYTES
    last_beat = (rows[0][0] + sum(length for _, length in rows) - 1) // BEAT_BYTES
    beat = first_beat
    row = 0
    while beat <= last_beat:
        # First row with bytes in the burst: skip rows that end before its first beat
        while (rows[row][0] + rows[row][1] - 1) // BEAT_BYTES < beat:
            row += 1
        end = last_beat
        end = min(end, (beat * BEAT_BYTES // boundary + 1) * boundary // BEAT_BYTES - 1)
        if row + ROWS_PER_BURST - 1 < len(rows):
            start, length = rows[row + ROWS_PER_BURST - 1]
            end = min(end, (start + length - 1) // BEAT_BYTES)
        bursts.append((beat * BEAT_BYTES, end - beat + 1))
        beat = end + 1
    return bursts


def store_strobes(words):
    """(address, strobes) of every write beat of a DMA_STORE: the bytes of its run."""
    beats = []
    for run in runs(fm.Dma(words)):
        first = run[0][0]
        last = first + sum(length for _, length in run) - 1
        for address, count in cut_run(run, WRITE_BOUNDARY):
            for beat in range(address, address + count * BEAT_BYTES, BEAT_BYTES):
                low = max(first, beat) - beat
                high = min(last, beat + BEAT_BYTES - 1) - beat
                beats.append((beat, ((1 << (high + 1)) - 1) ^ ((1 << low) - 1)))
    return beats


def command_bursts(words):
    """("R" or "W", address, beats) of every burst of a DMA_LOAD or DMA_STORE."""
    d = fm.Dma(words)
    load = d.opcode == fm.OP_DMA_LOAD
    boundary = READ_BOUNDARY if load else WRITE_BOUNDARY
    direction = "R" if load else "W"
    return [(direction, address, beats) for run in runs(d) for address, beats in
            cut_run(run, boundary)]


class WatchSession(Session):
    """A session that also writes the files of the burst and vector-unit monitors.

    bursts.txt names the ring, so that the monitor can tell fetches from DMA reads, and
    lists the bursts of the watched DMA commands when the case expects them exactly.
    vpu_watch.txt gives the state of the vector unit that every abort must find, and
    the watched VECTOR commands with the order in which they must start.
    """

    def __init__(self, name, seed=1, **kwargs):
        super().__init__(name, seed, **kwargs)
        self.watched = []
        self.exact_bursts = True
        self.burst_watch = True
        self.first_read_error = 0
        self.vpu_watch = {}
        self.vpu_commands = []
        self.vpu_expect = []

    def watch_vector(self, words, operands=None, rank=None, after=None, walk=None):
        """A VECTOR whose start the vector-unit monitor notes, at the first read of one of
        the named inputs (all of them by default). rank is the position at which it must
        start, counted from the last reset or abort, and after the count of commands that
        must be done, since then, before it starts. walk, the last stage of its program
        and whether its operation gathers, puts its start under the monitor's walk-rule
        check, which needs every command that the unit takes to be listed in order.
        Returns its number."""
        number = len(self.vpu_commands)
        decoded = fnp_vector.Vector(words, self.model.resolve)
        names = [o.name for o in decoded.inputs] if operands is None else operands
        spans = [(decoded.operands[name].base, decoded.operands[name].last(decoded.rows))
                 for name in names]
        self.vpu_commands.append(spans)
        if rank is not None:
            self.vpu_expect.append("rank %d %d" % (number, rank))
        if after is not None:
            self.vpu_expect.append("after %d %d" % (number, after))
        if walk is not None:
            length, gathers = walk
            self.vpu_expect.append("walk %d %d %d %d" % (number, decoded.op, length,
                                                         1 if gathers else 0))
        return number

    def watch(self, commands):
        """DMA commands whose bursts must be exactly those of the specification."""
        self.watched += [w for w in commands if w[0] & 0xF in (fm.OP_DMA_LOAD, fm.OP_DMA_STORE)]

    def write_files(self, folder):
        super().write_files(folder)
        if self.burst_watch:
            self.write_bursts(folder)
        if self.vpu_watch:
            with open(os.path.join(folder, "vpu_watch.txt"), "w") as out:
                out.write("# %s: vector unit at the abort and watched commands\n" % self.name)
                for key, value in self.vpu_watch.items():
                    if isinstance(value, tuple):
                        out.write("%s %s\n" % (key, " ".join("%d" % v for v in value)))
                    else:
                        out.write("%s %d\n" % (key, value))
                for line in self.vpu_read_lines():
                    out.write(line + "\n")
                for line in self.vpu_expect:
                    out.write(line + "\n")

    def vpu_read_lines(self):
        """The watched input spans, which must not meet those of another watched command."""
        lines = []
        for number, spans in enumerate(self.vpu_commands):
            for first, last in spans:
                for other, other_spans in enumerate(self.vpu_commands):
                    if other != number and any(low <= last and first <= high
                                               for low, high in other_spans):
                        raise fm.CaseError("watched VECTOR %d reads words of %d" % (number, other))
                lines.append("read %d %X %X" % (number, first, last))
        return lines

    def write_bursts(self, folder):
        with open(os.path.join(folder, "bursts.txt"), "w") as out:
            out.write("# %s: DMA bursts of the specification\n" % self.name)
            out.write("ring %X %X\n" % (self.ring_base, 64 * self.ring_size))
            out.write("exact %d\n" % (1 if self.exact_bursts else 0))
            if self.first_read_error:
                out.write("first_read_error %d\n" % self.first_read_error)
            if self.exact_bursts:
                for words in self.watched:
                    for direction, address, beats in command_bursts(words):
                        out.write("%s %X %d\n" % (direction, address, beats))
                    if words[0] & 0xF == fm.OP_DMA_STORE:
                        for address, strobes in store_strobes(words):
                            out.write("S %X %08X\n" % (address, strobes))
