"""Random batches of eight independent VECTOR commands, measured at the top level."""

import numpy as np

import fnp_model as fm
import fnp_plan as fp
import fnp_vector as fv
from cases import case, start
from vector_cases import (BF16, FP32, INT8, Arena, b2b_window, f32_array, finish_nan, positive,
                          random_values, vec)

FORMAT_LETTERS = {"B": BF16, "F": FP32, "I": INT8}
LETTER_OF = {fmt: letter for letter, fmt in FORMAT_LETTERS.items()}
OP_OF = {spec[0]: op for op, spec in fv.OPS.items()}

# Scalars: AdamW from P[0], SGD from P[7], SCALE and AXPY from one of P[10] to P[14]
ADAMW_P, SGD_P, SCALE_P = 0, 7, 10

# Shapes of the throughput rule: 1 to 4 rows of 1 to 32 columns, and up to three
# larger commands of up to 8 rows and 384 columns
SMALL_ROWS, SMALL_COLS = 4, 32
LARGE_ROWS, LARGE_COLS = 8, 384
LARGE_MAX = 3
BATCH = 8

# Memory latency of the case, as in perf_vector_alt, so that the fetch of eight short
# commands keeps ahead of their work
MIX_LATENCY = 2
# The rule without waits for changes of operation holds at 32 lanes
MIX_LANES = 32
ARENA_BASE, ARENA_WORDS = 0x1000, 0xE000


class Command:
    """One VECTOR of a batch: operation, shape, formats of its inputs and outputs in
    operand order (B, F or I), outputs placed on inputs ("z=x"), and the extra words
    of pitch beyond each row."""

    def __init__(self, name, rows, cols, inputs, outputs, in_place="", extra=0):
        self.name = name
        self.op = OP_OF[name]
        self.rows = rows
        self.cols = cols
        self.inputs = inputs
        self.outputs = outputs
        self.in_place = dict(pair.split("=") for pair in in_place.split()) if in_place else {}
        self.extra = extra
        _, input_names, output_names, _ = fv.OPS[self.op]
        self.formats = dict(zip(input_names + output_names,
                                [FORMAT_LETTERS[c] for c in inputs + outputs]))
        if len(inputs) != len(input_names) or len(outputs) != len(output_names):
            raise fm.CaseError("%s takes %d inputs and %d outputs"
                               % (name, len(input_names), len(output_names)))

    def as_tuple(self):
        in_place = " ".join("%s=%s" % pair for pair in self.in_place.items())
        return (self.name, self.rows, self.cols, self.inputs, self.outputs, in_place, self.extra)

    def text(self):
        text = "%s %dx%d %s>%s" % (self.name, self.rows, self.cols, self.inputs, self.outputs)
        if self.in_place:
            text += " " + ",".join("%s=%s" % pair for pair in self.in_place.items())
        return text

    def port_bound(self):
        """Accesses of the interface specification's Throughput section: one per operand
        and beat, and one per word of a QUANT or DEQUANT scale row."""
        beats = -(-self.cols // fv.BEAT_COLUMNS)
        count = 0
        for name in self.formats:
            if (self.op, name) in ((fv.QUANT, "z2"), (fv.DEQUANT, "y")):
                count += self.rows * -(-beats // 4)
            else:
                count += self.rows * beats
        return count


# Drawing a batch


def draw_formats(rng, op):
    """Formats of the operands, any mix the operation allows."""
    _, inputs, outputs, _ = fv.OPS[op]
    letters = []
    for name in inputs + outputs:
        choices = [LETTER_OF[fmt] for fmt in fv.allowed(op, name)]
        letters.append(choices[int(rng.integers(len(choices)))])
    return "".join(letters[:len(inputs)]), "".join(letters[len(inputs):])


def draw_in_place(rng, op, formats):
    """Outputs placed on inputs of the same format, each input taken once, scale rows
    never."""
    _, inputs, outputs, _ = fv.OPS[op]
    taken = set()
    pairs = []
    for out in outputs:
        if (op, out) == (fv.QUANT, "z2") or rng.random() >= 0.35:
            continue
        sources = [name for name in inputs if name not in taken and formats[name] == formats[out]
                   and (op, name) != (fv.DEQUANT, "y")]
        if sources:
            source = sources[int(rng.integers(len(sources)))]
            taken.add(source)
            pairs.append("%s=%s" % (out, source))
    return " ".join(pairs)


def draw_shape(rng, large):
    if not large:
        return int(rng.integers(1, SMALL_ROWS + 1)), int(rng.integers(1, SMALL_COLS + 1))
    if rng.random() < 0.8:
        return int(rng.integers(1, LARGE_ROWS + 1)), int(rng.integers(SMALL_COLS + 1,
                                                                       LARGE_COLS + 1))
    return int(rng.integers(SMALL_ROWS + 1, LARGE_ROWS + 1)), int(rng.integers(1, SMALL_COLS + 1))


def draw_batch(rng):
    """Eight commands of operations drawn from all 15, with 0 to 3 larger ones."""
    large = set(rng.choice(BATCH, int(rng.integers(LARGE_MAX + 1)), replace=False).tolist())
    batch = []
    for slot in range(BATCH):
        op = int(rng.integers(len(fv.OPS)))
        rows, cols = draw_shape(rng, slot in large)
        inputs, outputs = draw_formats(rng, op)
        command = Command(fv.OPS[op][0], rows, cols, inputs, outputs)
        in_place = draw_in_place(rng, op, command.formats)
        batch.append(Command(command.name, rows, cols, inputs, outputs, in_place,
                             int(rng.integers(4))))
    return batch


def random_batches(seed, count):
    rng = np.random.default_rng(seed)
    return [draw_batch(rng) for _ in range(count)]


# Placing a batch


def place_command(s, arena, command):
    """The command's words, on tensors of its own with random contents."""
    rng = s.rng
    op, rows, cols = command.op, command.rows, command.cols
    groups = -(-cols // fv.GROUP)
    _, input_names, output_names, scalars = fv.OPS[op]
    tensors = {}
    for index, name in enumerate(input_names):
        fmt = command.formats[name]
        extra = (command.extra + index) % 4
        if (op, name) == (fv.DEQUANT, "y"):
            values = random_values(rng, fmt, (rows, groups), 0.05, 0.0)
            tensors[name] = arena.tensor(rows, cols, fmt, elements=groups, values=values,
                                         extra=extra)
            continue
        values = random_values(rng, fmt, (rows, cols), 0.1 if name == "y" else 1.5, 0.02)
        if name == "v" or op == fv.SQRT:
            values = positive(values, fmt)
        tensors[name] = arena.tensor(rows, cols, fmt, values=values, extra=extra)
    for index, name in enumerate(output_names):
        fmt = command.formats[name]
        if name in command.in_place:
            tensors[name] = tensors[command.in_place[name]]
        elif (op, name) == (fv.QUANT, "z2"):
            tensors[name] = arena.tensor(rows, cols, fmt, elements=groups,
                                         extra=(command.extra + index + 1) % 4)
        else:
            tensors[name] = arena.tensor(rows, cols, fmt, extra=(command.extra + index + 1) % 4)
    p = {fv.ADAMW: ADAMW_P, fv.SGD: SGD_P}.get(op, 0)
    if scalars and op not in (fv.ADAMW, fv.SGD):
        p = SCALE_P + (rows + cols) % 5
    words = vec(op, rows, cols, p, **tensors)
    if fv.Vector(words, s.model.resolve).illegal():
        raise fm.CaseError("%s is illegal" % command.text())
    return words


def mix_params(rng):
    words = fv.adamw_scalars(1e-3, 0.01, 0.9, 0.999, 1e-8, 3) + fv.sgd_scalars(0.05, 0.01, 0.9)
    words += [int(v) for v in f32_array(rng.standard_normal(5) * 2)]
    return fm.param(words)


def check_independent(s, batch_words):
    """No command of a batch reads or writes a word that another writes."""
    decoded = [fv.Vector(words, s.model.resolve) for words in batch_words]

    def meet(a, b):
        return a[1] < b[1] + b[2] and b[1] < a[1] + a[2]

    for i, first in enumerate(decoded):
        for second in decoded[i + 1:]:
            for write in first.writes:
                if any(meet(write, region) for region in second.reads + second.writes):
                    raise fm.CaseError("two commands of a batch conflict")
            for write in second.writes:
                if any(meet(write, region) for region in first.reads):
                    raise fm.CaseError("two commands of a batch conflict")


def check_shapes(label, batch):
    """Eight commands of at most the rule's shapes, no more than three of them larger."""
    large = [c for c in batch if c.rows > SMALL_ROWS or c.cols > SMALL_COLS]
    if len(batch) != BATCH or len(large) > LARGE_MAX or any(
            c.rows > LARGE_ROWS or c.cols > LARGE_COLS for c in large):
        raise fm.CaseError("%s is not a batch of the throughput rule" % label)


def run_batches(s, batches):
    """Each batch on its own arena, loaded before its window and stored after it, so that
    every byte the batch writes is checked."""
    lay = fp.Layout(s, 0x0100_0000)
    from perf_cases import vector_window
    start(s)
    s.mark(s.name + " baseline")
    vector_window(s, "baseline", fm.nop())
    s.figure("batches", ",".join(label for label, _ in batches))
    for label, batch in batches:
        check_shapes(label, batch)
        arena = Arena(s, ARENA_BASE, ARENA_WORDS)
        words = [place_command(s, arena, command) for command in batch]
        check_independent(s, words)
        s.mark("%s %s operands" % (s.name, label))
        s.run([arena.load(lay), mix_params(s.rng)])
        # Every batch starts at a slot of the same place in a fetch burst of four
        pad = -(s.head + 1) % 4
        if pad:
            s.run([fm.nop()] * pad)
        s.mark("%s %s: %s" % (s.name, label, " / ".join(c.text() for c in batch)))
        first = len(s.model.vector_log)
        b2b_window(s, label + "_vector", words)
        log = s.model.vector_log[first:]
        counts = [entry["accesses"] for entry in log]
        if counts != [command.port_bound() for command in batch]:
            raise fm.CaseError("%s: model counts %s differ from %s" % (
                label, counts, [command.port_bound() for command in batch]))
        s.figure(label + "_commands", len(log))
        s.figure(label + "_accesses", sum(counts))
        s.figure(label + "_largest", max(counts))
        s.figure(label + "_ops", "/".join(fv.OPS[entry["op"]][0] for entry in log))
        s.run([arena.store(lay)])
    return finish_nan(s)


# Measured batches


# Batches of least margin that a search of random batches and their variants found, in
# queue order:
# (operation, rows, columns, input formats, output formats, outputs in place, pitch extra)
MIX_FOUND = (
    (
        ("ADAMW", 4, 9, "BFFF", "FBB", "", 1),
        ("MIN", 1, 5, "FI", "I", "", 0),
        ("QUANT", 1, 357, "B", "IF", "", 2),
        ("COPY", 1, 13, "I", "F", "", 1),
        ("MAX", 4, 24, "IF", "F", "", 2),
        ("SQRT", 4, 92, "F", "F", "", 0),
        ("QUANT", 6, 204, "B", "IF", "", 1),
        ("ADAMW", 1, 25, "BFFB", "FFB", "z2=u", 2),
    ),
    (
        ("ADAMW", 4, 9, "BFFF", "FBB", "", 1),
        ("QUANT", 1, 357, "B", "IF", "", 2),
        ("COPY", 1, 13, "I", "F", "", 1),
        ("MAX", 4, 24, "IF", "F", "", 2),
        ("SQRT", 4, 92, "F", "F", "", 0),
        ("QUANT", 1, 5, "F", "IF", "", 0),
        ("QUANT", 6, 204, "B", "IF", "", 1),
        ("ADAMW", 3, 20, "BBBB", "BFB", "z=u", 0),
    ),
    (
        ("QUANT", 1, 5, "F", "IF", "", 0),
        ("ADAMW", 4, 9, "BFFF", "FBB", "", 1),
        ("QUANT", 6, 204, "B", "IF", "", 1),
        ("QUANT", 1, 357, "B", "IF", "", 2),
        ("COPY", 1, 13, "I", "F", "", 1),
        ("MAX", 4, 24, "IF", "F", "", 2),
        ("SQRT", 4, 92, "F", "F", "", 0),
        ("ADAMW", 1, 25, "BFFB", "FFB", "z2=u", 2),
    ),
    (
        ("ADAMW", 4, 9, "BFFF", "FBB", "", 0),
        ("QUANT", 6, 204, "B", "IF", "", 0),
        ("COPY", 3, 18, "I", "I", "z=x", 0),
        ("SCALE", 1, 14, "F", "B", "", 0),
        ("SQRT", 4, 92, "F", "F", "", 0),
        ("QUANT", 1, 384, "B", "IF", "", 0),
        ("DIV", 1, 5, "BF", "F", "", 0),
        ("ADAMW", 1, 14, "BFBB", "BBF", "z2=v", 0),
    ),
    (
        ("ADAMW", 4, 9, "BFFF", "FBB", "", 0),
        ("QUANT", 8, 204, "B", "IF", "", 0),
        ("COPY", 1, 1, "I", "I", "z=x", 0),
        ("SCALE", 1, 1, "F", "B", "", 0),
        ("SQRT", 4, 92, "F", "F", "", 0),
        ("QUANT", 1, 357, "B", "IF", "", 0),
        ("DIV", 1, 1, "BF", "F", "", 0),
        ("ADAMW", 1, 14, "BFBB", "BBF", "z2=v", 0),
    ),
    (
        ("ADAMW", 3, 13, "BFFF", "BFF", "", 3),
        ("COPY", 1, 357, "F", "B", "", 2),
        ("DEQUANT", 2, 4, "IF", "F", "", 0),
        ("QUANT", 4, 92, "B", "IF", "", 0),
        ("AXPY", 1, 5, "FF", "I", "", 0),
        ("DIV", 1, 318, "FI", "I", "z=y", 2),
        ("ADAMW", 1, 14, "BFBB", "BBF", "z2=v", 1),
        ("ADAMW", 2, 6, "BFBB", "FFB", "z=y z3=u", 2),
    ),
    (
        ("DIV", 1, 18, "FI", "B", "", 0),
        ("SGD", 2, 5, "FFB", "FB", "", 0),
        ("SCALE", 1, 165, "I", "I", "", 0),
        ("SQRT", 1, 292, "B", "B", "", 1),
        ("SGD", 3, 10, "FFF", "BB", "", 1),
        ("MAX", 4, 15, "IF", "F", "", 0),
        ("QUANT", 3, 28, "F", "IF", "", 0),
        ("ADAMW", 2, 30, "BBFB", "BBF", "z3=u", 0),
    ),
    (
        ("ADAMW", 4, 9, "BFFF", "FBB", "", 1),
        ("SCALE", 3, 37, "I", "F", "", 3),
        ("QUANT", 1, 357, "B", "IF", "", 2),
        ("DEQUANT", 2, 20, "IF", "B", "", 3),
        ("QUANT", 4, 92, "F", "IF", "", 0),
        ("AXPY", 3, 7, "FB", "F", "z=x", 3),
        ("SCALE", 2, 6, "F", "I", "", 2),
        ("ADAMW", 1, 14, "BFBB", "BBF", "z2=v", 1),
    ),
    (
        ("MUL", 1, 16, "BF", "B", "", 0),
        ("AXPY", 1, 11, "BB", "F", "", 0),
        ("MAX", 1, 8, "BI", "F", "", 2),
        ("SCALE", 1, 11, "B", "B", "", 1),
        ("FMA", 2, 26, "IBB", "F", "", 3),
        ("SQRT", 1, 3, "B", "F", "", 1),
        ("QUANT", 4, 15, "F", "IF", "", 3),
        ("ADAMW", 4, 24, "BBFB", "FFF", "z=u", 3),
    ),
    (
        ("MUL", 1, 1, "IF", "I", "", 0),
        ("AXPY", 1, 1, "IF", "I", "", 0),
        ("MAX", 1, 1, "IB", "B", "", 0),
        ("SCALE", 1, 1, "B", "B", "", 0),
        ("MIN", 1, 1, "BI", "F", "", 0),
        ("SQRT", 1, 1, "I", "B", "", 0),
        ("QUANT", 4, 15, "F", "IF", "", 0),
        ("ADAMW", 4, 24, "BBFB", "FFF", "z=u", 0),
    ),
    (
        ("MUL", 2, 9, "BF", "F", "", 2),
        ("AXPY", 1, 1, "FI", "I", "", 1),
        ("SCALE", 1, 12, "B", "I", "", 3),
        ("SCALE", 1, 11, "F", "F", "z=x", 1),
        ("MUL", 2, 26, "FI", "B", "", 3),
        ("MAX", 1, 2, "BB", "B", "", 3),
        ("QUANT", 4, 15, "F", "IF", "", 3),
        ("ADAMW", 3, 2, "FFBF", "BBF", "", 1),
    ),
    (
        ("COPY", 2, 9, "F", "B", "", 2),
        ("MIN", 1, 3, "FI", "B", "", 1),
        ("MIN", 1, 3, "BB", "I", "", 0),
        ("ADD", 1, 11, "FI", "B", "", 1),
        ("MAX", 3, 5, "FI", "F", "", 0),
        ("MUL", 1, 11, "FB", "B", "", 0),
        ("QUANT", 4, 15, "F", "IF", "", 3),
        ("ADAMW", 4, 24, "BBFB", "FFF", "z=u", 3),
    ),
)

# Random batches drawn beside them, from a fixed seed
MIX_DRAW_SEED, MIX_DRAWN = 90, 4


@case
def perf_vector_mix(seed):
    """Batches of eight independent VECTOR commands of random operations, shapes and
    formats, each against the sum of its port-bound counts: the batches of least margin
    that a search found and a few drawn from a fixed seed."""
    import fnp_watch as fw
    s = fw.WatchSession("perf_vector_mix", seed, latency=MIX_LATENCY, backpressure=0)
    s.meta["ooo"] = 0
    s.burst_watch = False
    s.vpu_watch = {"lanes": MIX_LANES, "aborts": 0}
    batches = [("found%02d" % (i + 1), [Command(*spec) for spec in batch])
               for i, batch in enumerate(MIX_FOUND)]
    batches += [("drawn%d" % (i + 1), batch)
                for i, batch in enumerate(random_batches(MIX_DRAW_SEED, MIX_DRAWN))]
    return run_batches(s, batches)
