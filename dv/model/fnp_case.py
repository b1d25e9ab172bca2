"""Test-case sessions: the APB script, the ring and the DRAM images beside the model."""

import os

import numpy as np

import fnp_model as fm
import fnp_vector
from fnp_model import REG


class Session:
    def __init__(self, name, seed=1, ring_base=0x0010_0000, ring_size=1024, latency=250,
                 backpressure=20):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.model = fm.Model()
        self.init = fm.Dram()
        self.lines = []
        self.meta = {"latency": latency, "backpressure": backpressure, "ooo": 1, "seed": seed}
        self.ring_base = ring_base
        self.ring_size = ring_size
        self.head = 0
        self.tail = 0
        self.slots = {}
        self.cycles = 0
        self.pending = []
        self.guard = 32
        self.figures = {}
        self.either = []

    # DRAM contents placed before the run

    def place(self, address, data):
        data = np.frombuffer(bytes(data), dtype=np.uint8) if not isinstance(data, np.ndarray) \
            else data.astype(np.uint8).reshape(-1)
        for start, length in self.model.dram_suspect:
            if address < start + length and start < address + len(data):
                raise fm.CaseError("DRAM at %x is placed where a store writes" % address)
        self.init.write(address, data)
        self.model.dram.write(address, data)

    def place_bf16(self, address, values):
        self.place(address, np.asarray(values, dtype=np.uint16).view(np.uint8))

    def random_bytes(self, count):
        return self.rng.integers(0, 256, count, dtype=np.uint8)

    # APB script

    def line(self, text):
        self.lines.append(text)

    def mark(self, text):
        self.line("MARK " + text)

    def write(self, name, value):
        self.line("W %03X %08X" % (REG[name] if isinstance(name, str) else name, value & 0xFFFFFFFF))

    def write_refused(self, name, value):
        self.line("WE %03X %08X" % (REG[name] if isinstance(name, str) else name, value & 0xFFFFFFFF))

    def read(self, name, expect=None, mask=0xFFFFFFFF):
        offset = REG[name] if isinstance(name, str) else name
        if expect is None:
            expect = self.model.reg[name]
        self.line("R %03X %08X %08X" % (offset, expect & mask, mask))

    def read_refused(self, offset):
        self.line("RE %03X" % offset)

    def poll(self, name, mask, value, cycles):
        self.line("POLL %03X %08X %08X %X" % (REG[name], mask, value, cycles))

    def print_counter(self, name, label):
        """Both halves of a 64-bit counter, LO first, as one METRIC line."""
        self.line("PRINT64 %03X %s" % (REG[name + "_LO"], label))

    def either_word(self, address, first, second):
        """A DRAM granule of 16 bytes that must hold one of two values, such as a word
        that a command cut short by an abort may or may not have written."""
        assert address % 16 == 0
        self.either.append((address, bytes(first), bytes(second)))

    def figure(self, label, value):
        """A figure of the model that the performance check compares with the METRIC lines."""
        self.figures[label] = value

    def idle(self, cycles):
        self.line("IDLE %X" % cycles)
        self.cycles += cycles

    def abort_when(self, reads=0, writes=0, counter=None, minimum=0, timeout=20000,
                   stamp=None, label=None):
        """Write CTRL with ENABLE and ABORT as soon as the ports show the state: at least
        reads and writes AXI bursts outstanding and, with a counter, its LO register
        grown between two reads in a row and at least at minimum. The testbench checks
        that the state held at the abort write, and a state not seen within the timeout
        fails the case.

        With a stamp, the 64-bit counter of that name is read right before the abort
        write and printed as METRIC label. A stamp goes only with a state of bursts,
        because a watched counter must be read right before the write."""
        offset = REG[counter + "_LO"] if counter else 0
        text = "%X %X %03X %X %X" % (reads, writes, offset, minimum, timeout)
        if stamp:
            assert label and not counter and (reads or writes)
            self.line("ABORTSTAMP %s %03X %s" % (text, REG[stamp + "_LO"], label))
        else:
            self.line("ABORTWHEN " + text)
        self.cycles += timeout

    def wait_irq(self, cycles):
        self.line("WAITIRQ %X" % cycles)

    def errinj(self, first, last, resp, direction):
        self.line("ERRINJ %X %X %X %s" % (first, last, resp, direction))
        self.model.injections.append((first, last, resp, direction))

    def errhold(self, first, last, resp, direction):
        """An error response that waits at the port until abort_at releases it. On reads it
        answers only the beats that hold bytes of the range, on writes every burst that
        does. The first response it gives is the one held, and it is used once."""
        self.line("ERRHOLD %X %X %X %s" % (first, last, resp, direction))
        self.model.injections.append((first, last, resp, direction))

    def abort_at(self, offset, timeout=20000):
        """Write CTRL with ENABLE and ABORT with its access phase offset cycles after the
        cycle in which the held response is accepted, or -offset cycles (at least 2)
        ahead of it. The testbench fails the case if the distance comes out otherwise."""
        assert offset >= 0 or offset <= -2
        self.line("ABORTAT %d %X" % (offset, timeout))
        self.cycles += timeout

    def reset_when(self, counter, minimum, offset, cycles, timeout=20000):
        """Once two reads in a row of a counter's LO register show growth and a value of at
        least minimum, hold reset for cycles cycles, starting offset + 1 cycles after the
        access phase of the second read."""
        self.line("RESETWHEN %03X %X %X %X %X" % (REG[counter + "_LO"], minimum, offset, cycles,
                                                  timeout))
        self.cycles += timeout
        self.model.reset()

    def errclr(self):
        self.line("ERRCLR")
        self.model.injections = []

    def reset(self, cycles=4):
        self.line("RESET %X" % cycles)
        self.model.reset()

    # Ring

    def ring_setup(self, tail=0):
        self.tail = self.head = tail
        self.model.reg["RING_BASE_LO"] = self.ring_base & 0xFFFFFFC0
        self.model.reg["RING_BASE_HI"] = (self.ring_base >> 32) & 0xFF
        self.model.reg["RING_SIZE"] = self.ring_size
        self.model.reg["RING_TAIL"] = tail
        self.model.reg["RING_HEAD"] = tail
        self.write("RING_BASE_LO", self.ring_base & 0xFFFFFFFF)
        self.write("RING_BASE_HI", self.ring_base >> 32)
        self.write("RING_SIZE", self.ring_size)
        self.write("RING_TAIL", tail)
        self.write("RING_HEAD", tail)

    def enable(self):
        self.model.reg["CTRL"] = 1
        self.write("CTRL", 1)

    def push(self, commands):
        """Write commands into the ring image from the head on. Returns their indices."""
        indices = []
        for words in commands:
            index = self.head
            slot = index % self.ring_size
            data = fm.command_bytes(words)
            if slot in self.slots and self.slots[slot] != data:
                raise fm.CaseError("ring slot %d would need rewriting" % slot)
            if slot not in self.slots:
                self.slots[slot] = data
                self.place(self.ring_base + 64 * slot, data)
            self.pending.append(words)
            indices.append(index)
            self.head = (self.head + 1) & 0xFFFFFFFF
        return indices

    def kick(self):
        """Advance RING_HEAD and let the model run what it fetches."""
        self.model.reg["RING_HEAD"] = self.head
        self.write("RING_HEAD", self.head)
        self.model.run_ring()
        budget = estimate_cycles(self.pending)
        self.pending = []
        self.cycles += budget
        return budget

    def kick_unfinished(self, commands):
        """Push and start commands that an abort or reset will cut short.

        The model does not run them. The case calls forget_writes for each command that
        may have started, and leaves alone the ones that cannot have started by the cut.
        """
        indices = self.push(commands)
        self.pending = []
        self.model.reg["RING_HEAD"] = self.head
        self.write("RING_HEAD", self.head)
        self.model.reg["RING_TAIL"] = self.head
        return indices

    def forget_writes(self, words):
        op = words[0] & 0xF
        if op == fm.OP_VECTOR:
            vec = fnp_vector.Vector(words, self.model.resolve)
            written = vec.written_words() % fm.UMEM_WORDS
            self.model.umem.unknown[written] = True
            self.model.umem.touched[written] = True
            return
        decoded = fm.Contract(words) if op == fm.OP_CONTRACT else fm.Dma(words)
        for space, base, length in decoded.writes:
            if space == fm.SPACE_DRAM:
                self.model.dram.forget(base * 16, length * 16)
                self.model.dram_suspect.append((base * 16, length * 16))
            elif space == fm.SPACE_UMEM:
                words_range = (base + np.arange(length)) % fm.UMEM_WORDS
                self.model.umem.unknown[words_range] = True
                self.model.umem.touched[words_range] = True
            elif space == fm.SPACE_ACC:
                rows = np.arange(base // 32, (base + length + 31) // 32) % fm.ACC_ROWS
                self.model.acc_unknown[rows] = True
        if op == fm.OP_CONTRACT:
            self.model.pe_acc_unknown[:] = True
            self.model.stat_unknown[:] = True

    def run(self, commands, irq=True, check=True):
        """Push commands and a closing barrier, kick, and wait for the barrier."""
        self.push(list(commands) + [fm.barrier(irq=irq)])
        barrier_index = (self.head - 1) & 0xFFFFFFFF
        budget = self.kick()
        if irq:
            self.wait_irq(budget)
            self.read("IRQ_STATUS", fm.IRQ_BARRIER, fm.IRQ_BARRIER)
            self.write("IRQ_STATUS", fm.IRQ_BARRIER)
            self.model.reg["IRQ_STATUS"] &= ~fm.IRQ_BARRIER
        else:
            self.poll("BARRIER_INDEX", 0xFFFFFFFF, barrier_index, budget)
        if check:
            self.read("BARRIER_INDEX")
            self.read("BARRIER_COUNT")
            self.read("ERR_CODE")
        return barrier_index

    # Images

    def end(self):
        self.line("END")

    def write_files(self, folder):
        os.makedirs(folder, exist_ok=True)
        self.meta.setdefault("watchdog", max(200000, 4 * self.cycles))
        with open(os.path.join(folder, "dram_init.txt"), "w") as out:
            out.write("# %s: initial DRAM, 32-byte beats\n" % self.name)
            for page in sorted(self.init.pages):
                data = self.init.pages[page]
                for beat in range(0, 4096, 32):
                    chunk = data[beat:beat + 32]
                    if chunk.any():
                        out.write("%X %s\n" % (page * 4096 + beat, beat_hex(chunk)))
        beats = set()
        for address, length in self.model.dram_suspect:
            first = (address - self.guard) // 32
            last = (address + length - 1 + self.guard) // 32
            beats.update(range(first, last + 1))
        with open(os.path.join(folder, "dram_expect.txt"), "w") as out:
            out.write("# %s: expected DRAM, unknown bytes masked off\n" % self.name)
            for beat in sorted(beats):
                data, unknown = self.model.dram.read(beat * 32, 32)
                mask = 0
                for i in range(32):
                    if not unknown[i]:
                        mask |= 1 << i
                out.write("%X %s %08X\n" % (beat * 32, beat_hex(data), mask))
        if self.either:
            self.meta["either"] = len(self.either)
            with open(os.path.join(folder, "dram_either.txt"), "w") as out:
                out.write("# %s: 16-byte granules that hold one of two values\n" % self.name)
                for address, first, second in self.either:
                    out.write("%X %s %s\n" % (address, beat_hex(np.frombuffer(first, np.uint8)),
                                              beat_hex(np.frombuffer(second, np.uint8))))
        with open(os.path.join(folder, "apb.txt"), "w") as out:
            out.write("# %s\n" % self.name)
            out.write("\n".join(self.lines) + "\n")
        with open(os.path.join(folder, "meta.txt"), "w") as out:
            for key, value in self.meta.items():
                out.write("%s %s\n" % (key, value))
        if self.figures:
            with open(os.path.join(folder, "perf.txt"), "w") as out:
                out.write("# %s: figures of the reference model\n" % self.name)
                for label, value in self.figures.items():
                    out.write("%s %s\n" % (label, value))


def beat_hex(chunk):
    return "".join("%02X" % b for b in reversed(chunk.tolist()))


# Assumed: STATUS.IDLE is 1 once every fetched command has retired and the ring is
# empty, whether or not CTRL.ENABLE is set.


def estimate_cycles(commands):
    """Generous cycle budget for a batch: fetch latency, DMA beats and contraction steps."""
    total = 2000 + 400 * ((len(commands) + 3) // 4)
    model_levels = {}
    for words in commands:
        op = words[0] & 0xF
        if op == fm.OP_LOOP:
            model_levels[fm.field(words[0], 14, 12)] = fm.field(words[1], 15, 0)
        elif op in (fm.OP_DMA_LOAD, fm.OP_DMA_STORE):
            d = fm.Dma(words)
            rows = d.counts[0] * d.counts[1] * d.counts[2]
            total += 600 + rows * (4 + (d.row_bytes + 31) // 32 * 2)
        elif op == fm.OP_VECTOR:
            total += 400 + 2 * fnp_vector.Vector(words, lambda fmt: fmt & 3).accesses()
        elif op == fm.OP_CONTRACT:
            depth = fm.field(words[3], 27, 25)
            steps = 1
            for level in range(min(depth, 6)):
                steps *= model_levels.get(level, 1)
            total += 400 + 8 * steps
    return 3 * total
