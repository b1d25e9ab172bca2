"""Top-level scenarios of the vector unit."""

import copy

import numpy as np

import fnp_model as fm
import fnp_numerics as fn
import fnp_plan as fp
import fnp_vector as fv
from cases import OS, case, copy_job, finish, prefill, recover_from_abort, start, wait_stop
from fnp_case import Session

BF16, FP32, INT8 = fm.FMT_BF16, fm.FMT_FP32, fm.FMT_INT8
ELEMENT_DTYPE = {BF16: "<u2", FP32: "<u4", INT8: "i1"}

# FP32 patterns that every operation meets now and then: zeros, infinities, NaNs
# with payloads, subnormals, the extremes and halves that INT8 rounds to even
SPECIAL_F32 = np.array([
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001, 0x7F800001,
    0x00000001, 0x807FFFFF, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000, 0x3F800000, 0xBF800000,
    0x40200000, 0xC0600000, 0x42FF0000, 0xC3008000, 0x3F000000, 0xBF000000, 0x3FC00000,
], dtype=np.uint32)
SPECIAL_BF16 = np.array([
    0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0xFFC1, 0x7F81, 0x0001, 0x807F, 0x7F7F, 0xFF7F,
    0x0080, 0x3F80, 0xBF80, 0x4020, 0xC060, 0x42FF, 0xC301, 0x3F00, 0xBF00, 0x3FC0,
], dtype=np.uint16)


def random_values(rng, fmt, shape, scale=1.0, special=0.1):
    """Raw element bits of one format, normal values with some special patterns mixed in."""
    if fmt == INT8:
        return rng.integers(-128, 128, shape).astype(np.int8)
    normal = rng.standard_normal(shape) * scale
    if fmt == FP32:
        bits = normal.astype(np.float32).view(np.uint32)
        table = SPECIAL_F32
    else:
        bits = fn.bf16_from_float(normal)
        table = SPECIAL_BF16
    mask = rng.random(shape) < special
    return np.where(mask, rng.choice(table, shape), bits).astype(bits.dtype)


def f32_array(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def bf16_array(values):
    return fn.bf16_from_float(values)


def small_build():
    """A case for a build with fewer engines, whose memory and lanes are smaller."""
    return fm.BUILD_ENGINES < fm.NUM_ENGINES


class Tensor:
    """An operand's place in the unified memory."""

    def __init__(self, base, pitch, rows, elements, fmt, code=None):
        self.base = base
        self.pitch = pitch
        self.rows = rows
        self.elements = elements
        self.fmt = fmt
        self.code = fmt if code is None else code
        self.row_words = fv.ceil_div(elements * fv.ELEMENT_BYTES[fmt], 16)

    def operand(self):
        return (self.base, self.pitch, self.code)

    def last(self):
        return self.base + (self.rows - 1) * self.pitch + self.row_words - 1

    def with_code(self, code):
        return Tensor(self.base, self.pitch, self.rows, self.elements, self.fmt, code)

    def read(self, model):
        """Element bits as stored, rows x elements, from the model's unified memory."""
        out = []
        for r in range(self.rows):
            data, unknown = model.umem.words(np.arange(self.base + r * self.pitch,
                                                       self.base + r * self.pitch + self.row_words))
            width = self.elements * fv.ELEMENT_BYTES[self.fmt]
            if unknown.reshape(-1)[:width].any():
                raise fm.CaseError("tensor at %04x row %d undefined" % (self.base, r))
            out.append(data.reshape(-1)[:width].view(ELEMENT_DTYPE[self.fmt]))
        return np.array(out)

    def as_float(self, model):
        bits = self.read(model)
        if self.fmt == FP32:
            return bits.astype(np.uint32).view(np.float32).astype(np.float64)
        if self.fmt == BF16:
            return fn.bf16_bits_to_f32(bits).astype(np.float64)
        return bits.astype(np.float64)


class Arena:
    """A stretch of the unified memory with random background, loaded and stored whole.

    Tensors are placed in it with guard words between them, and the store of the whole
    stretch shows every word a command writes outside its rows.
    """

    def __init__(self, session, base, words):
        self.session = session
        self.base = base
        self.words = words
        self.next = base
        self.image = session.random_bytes(words * 16).reshape(words, 16)

    def tensor(self, rows, cols, fmt, values=None, pitch=None, extra=0, guard=2,
               elements=None, at_end=False):
        elements = cols if elements is None else elements
        row_words = fv.ceil_div(elements * fv.ELEMENT_BYTES[fmt], 16)
        pitch = row_words + extra if pitch is None else pitch
        span = (rows - 1) * pitch + row_words
        base = self.next + guard
        self.next = base + max(span, row_words) + guard
        if at_end:
            base = self.base + self.words - span
            if base < self.next - guard:
                raise fm.CaseError("arena at %04x is full" % self.base)
            self.next = self.base + self.words
        if self.next > self.base + self.words:
            raise fm.CaseError("arena at %04x is full" % self.base)
        tensor = Tensor(base, pitch, rows, elements, fmt)
        if values is not None:
            self.fill(tensor, values)
        return tensor

    def like(self, other, fmt=None, extra=0, values=None):
        return self.tensor(other.rows, other.elements, other.fmt if fmt is None else fmt,
                           values=values, extra=extra)

    def fill(self, tensor, values):
        values = np.asarray(values)
        for r in range(tensor.rows):
            data = np.ascontiguousarray(values[r].astype(ELEMENT_DTYPE[tensor.fmt])).view(np.uint8)
            start_word = tensor.base + r * tensor.pitch - self.base
            flat = self.image[start_word:start_word + tensor.row_words].reshape(-1)
            flat[:len(data)] = data
            self.image[start_word:start_word + tensor.row_words] = flat.reshape(-1, 16)

    @property
    def used(self):
        return self.next - self.base

    def load(self, lay):
        """Load of the words placed so far. Tensors come first."""
        dram = lay.take_dram(self.used * 16)
        self.session.place(dram, self.image[:self.used].reshape(-1))
        return fm.dma_load(dram, self.base, self.used * 16)

    def store(self, lay):
        dram = lay.take_dram(self.used * 16 + 128) + 64
        prefill(self.session, dram, self.used * 16)
        self.dram = dram
        return fm.dma_store(dram, self.base, self.used * 16)


def vec(op, rows, cols, p=0, **tensors):
    return fv.vector(op, rows, cols, p, **{n: t.operand() for n, t in tensors.items()})


def finish_nan(s):
    """Close a case whose commands may have stored a NaN."""
    s.read("NAN_INDEX")
    return finish(s, fm.STATUS_IDLE | (fm.STATUS_NAN_SEEN if s.model.nan_seen else 0))


# Every operation


SHAPES = ((3, 1), (2, 31), (2, 33), (3, 100), (1, 64), (4, 7), (2, 65))
ELEMENTWISE_FORMATS = (
    ("bf16", lambda i: BF16, BF16),
    ("fp32", lambda i: FP32, FP32),
    ("int8", lambda i: INT8, INT8),
    ("mixed to fp32", lambda i: (BF16, INT8, FP32)[i % 3], FP32),
    ("mixed to bf16", lambda i: (FP32, INT8, BF16)[i % 3], BF16),
    ("mixed to int8", lambda i: (FP32, BF16, INT8)[i % 3], INT8),
)
OPTIMIZER_FORMATS = (
    ("bf16", {n: BF16 for n in fv.OPERANDS}),
    ("fp32", {n: FP32 for n in fv.OPERANDS}),
    ("mixed", dict(x=BF16, y=FP32, u=FP32, v=BF16, z=BF16, z2=FP32, z3=BF16)),
)


def input_scale(op, out_fmt):
    """Spread of the inputs, wide for INT8 outputs so that codes are not all small."""
    return 40.0 if out_fmt == INT8 and op not in (fv.MUL, fv.FMA) else 3.0


class OpsBuilder:
    def __init__(self, s, arena):
        self.s = s
        self.arena = arena
        self.commands = []
        self.count = 0

    def shape(self):
        rows, cols = SHAPES[self.count % len(SHAPES)]
        extra = (0, 1, 3, 2)[self.count % 4]
        self.count += 1
        return rows, cols, extra

    def params(self, values):
        self.commands.append(fm.param(values))

    def elementwise(self, op, formats, out_fmt, in_place):
        rng = self.s.rng
        rows, cols, extra = self.shape()
        names = fv.OPS[op][1]
        scale = input_scale(op, out_fmt)
        tensors = {}
        for i, name in enumerate(names):
            fmt = formats(i)
            tensors[name] = self.arena.tensor(rows, cols, fmt, extra=extra,
                                              values=random_values(rng, fmt, (rows, cols), scale))
        if in_place and tensors["x"].fmt == out_fmt:
            tensors["z"] = tensors["x"]
        else:
            tensors["z"] = self.arena.tensor(rows, cols, out_fmt, extra=(extra + 1) % 4)
        p = 0
        if fv.OPS[op][3]:
            p = (0, 7, 14)[self.count % 3]
            scalars = f32_array(rng.standard_normal(15) * 2)
            self.params([int(v) for v in scalars])
        self.commands.append(vec(op, rows, cols, p, **tensors))

    def quant(self, x_fmt):
        rng = self.s.rng
        rows, cols, extra = self.shape()
        x = self.arena.tensor(rows, cols, x_fmt, extra=extra,
                              values=random_values(rng, x_fmt, (rows, cols), 3.0, 0.02))
        z = self.arena.tensor(rows, cols, INT8, extra=1)
        scales = self.arena.tensor(rows, cols, FP32, elements=fv.ceil_div(cols, 32), extra=extra)
        self.commands.append(vec(fv.QUANT, rows, cols, x=x, z=z, z2=scales))
        return x, z, scales

    def dequant(self, out_fmt):
        rng = self.s.rng
        rows, cols, extra = self.shape()
        groups = fv.ceil_div(cols, 32)
        codes = self.arena.tensor(rows, cols, INT8, extra=extra,
                                  values=random_values(rng, INT8, (rows, cols)))
        scales = self.arena.tensor(rows, cols, FP32, elements=groups, extra=1,
                                   values=random_values(rng, FP32, (rows, groups), 0.01, 0.1))
        z = self.arena.tensor(rows, cols, out_fmt, extra=extra)
        self.commands.append(vec(fv.DEQUANT, rows, cols, x=codes, y=scales, z=z))

    def optimizer(self, op, formats, in_place):
        rng = self.s.rng
        rows, cols, extra = self.shape()
        names = fv.OPS[op][1]
        tensors = {}
        for name in names:
            scale = 0.1 if name == "y" else 1.0
            values = random_values(rng, formats[name], (rows, cols), scale, 0.03)
            if name == "v":
                values = positive(values, formats[name])
            tensors[name] = self.arena.tensor(rows, cols, formats[name], extra=extra, values=values)
        pairs = (("z", "x"), ("z2", "u"), ("z3", "v"))
        for out, source in pairs[:len(fv.OPS[op][2])]:
            if in_place and formats[out] == formats[source]:
                tensors[out] = tensors[source]
            else:
                tensors[out] = self.arena.tensor(rows, cols, formats[out], extra=extra)
        if op == fv.SGD:
            p = 12 if self.count % 2 else 0
            scalars = fv.sgd_scalars(0.05, 0.01, 0.9)
        else:
            p = 8 if self.count % 2 else 0
            scalars = fv.adamw_scalars(1e-3, 0.01, 0.9, 0.999, 1e-8, 1 + self.count % 5)
        words = [int(v) for v in f32_array(rng.standard_normal(15))]
        words[p:p + len(scalars)] = scalars
        self.params(words)
        self.commands.append(vec(op, rows, cols, p, **tensors))


def positive(values, fmt):
    """Second moments are never negative."""
    sign = np.uint32(0x80000000) if fmt == FP32 else np.uint16(0x8000)
    return values & ~sign


@case
def vector_ops(seed):
    """Every operation in BF16, FP32 and INT8 where allowed, mixed formats, odd columns,
    wide pitches, in-place outputs and guard words around every output."""
    s = Session("vector_ops", seed)
    lay = fp.Layout(s, 0x0100_0000)
    rng = s.rng
    # The arena ends below 0x1F80, where the top arena lands in a four-engine build
    arena = Arena(s, 0x0800, 0x1780)
    build = OpsBuilder(s, arena)

    for op in range(fv.QUANT):
        for number, (_, formats, out_fmt) in enumerate(ELEMENTWISE_FORMATS):
            build.elementwise(op, formats, out_fmt, in_place=(number + op) % 3 == 1)
    for x_fmt in (BF16, FP32):
        build.quant(x_fmt)
    for out_fmt in (BF16, FP32):
        build.dequant(out_fmt)
    for op in (fv.SGD, fv.ADAMW):
        for number, (_, formats) in enumerate(OPTIMIZER_FORMATS):
            build.optimizer(op, formats, in_place=number != 2)
    commands = build.commands

    # MIN and MAX on signed zeros and NaN, DIV and SQRT on the IEEE corner cases
    x = arena.tensor(1, 8, FP32, values=f32_array([[0, -0.0, 0, -0.0, np.nan, 1, -np.inf, 3]]))
    y = arena.tensor(1, 8, FP32, values=f32_array([[-0.0, 0, 0, -0.0, 1, np.nan, 5, 3]]))
    for op in (fv.MIN, fv.MAX):
        commands.append(vec(op, 1, 8, x=x, y=y, z=arena.like(x)))
    num = arena.tensor(1, 8, FP32, values=f32_array([[0, 1, -1, np.inf, -np.inf, -0.0, 7, 1e-45]]))
    den = arena.tensor(1, 8, FP32, values=f32_array([[0, 0, -0.0, np.inf, 2, 3, -0.0, 1e30]]))
    commands.append(vec(fv.DIV, 1, 8, x=num, y=den, z=arena.like(num)))
    roots = arena.tensor(1, 8, FP32, values=f32_array([[-0.0, 0, -1, np.inf, -np.inf, 2, 1e-45,
                                                        np.nan]]))
    commands.append(vec(fv.SQRT, 1, 8, x=roots, z=arena.like(roots, fmt=BF16)))

    # A broadcast row (input pitch 0), one output row at pitch 0, and unused operand
    # fields holding garbage, a reserved format included
    row = arena.tensor(1, 40, BF16, values=random_values(rng, BF16, (1, 40)))
    wide = arena.tensor(5, 40, FP32, extra=1, values=random_values(rng, FP32, (5, 40)))
    broadcast = Tensor(row.base, 0, 5, 40, BF16)
    commands.append(vec(fv.ADD, 5, 40, x=broadcast, y=wide, z=arena.tensor(5, 40, BF16, extra=2)))
    single = arena.tensor(1, 20, FP32, values=random_values(rng, FP32, (1, 20)))
    single_out = arena.tensor(1, 20, INT8)
    commands.append(vec(fv.COPY, 1, 20, x=single, z=Tensor(single_out.base, 0, 1, 20, INT8)))
    garbage = fv.vector(fv.COPY, 1, 20, x=single.operand(), z=arena.like(single).operand())
    for position in range(1, 7):
        if fv.OPERANDS[position] != "z":
            garbage[2 + position] = int(rng.integers(0, 1 << 32))
            garbage[9] |= fm.put(3, 3 * position + 2, 3 * position)
    garbage[9] |= 0xFFE00000
    commands.append(garbage)

    # Formats through the precision classes: weights FP32, activations BF16, gradients INT8
    prec = BF16 | FP32 << 2 | INT8 << 4 | FP32 << 6
    a = arena.tensor(3, 50, FP32, values=random_values(rng, FP32, (3, 50), 40.0))
    b = arena.tensor(3, 50, BF16, values=random_values(rng, BF16, (3, 50), 40.0))
    c = arena.tensor(3, 50, INT8)
    commands += [fm.config(prec),
                 vec(fv.ADD, 3, 50, x=a.with_code(fm.FMT_WGT), y=b.with_code(fm.FMT_ACT),
                     z=c.with_code(fm.FMT_GRAD)),
                 fm.config(0)]

    # A chain through one tensor, the second step in place, and wide rows
    first = arena.tensor(2, 300, FP32, values=random_values(rng, FP32, (2, 300), 1.0, 0.0))
    second = arena.tensor(2, 300, FP32, values=random_values(rng, FP32, (2, 300), 1.0, 0.0))
    product = arena.tensor(2, 300, FP32, extra=5)
    commands.append(vec(fv.MUL, 2, 300, x=first, y=second, z=product))
    commands.append(vec(fv.SQRT, 2, 300, x=product, z=product))
    codes = arena.tensor(1, 1000, INT8, values=random_values(rng, INT8, (1, 1000)))
    commands.append(vec(fv.COPY, 1, 1000, x=codes, z=arena.like(codes, fmt=BF16)))

    # An operand whose last word is the top of the unified memory
    top = Arena(s, 0xFF80, 0x80)
    high = top.tensor(3, 64, BF16, values=random_values(rng, BF16, (3, 64)), guard=1)
    last = top.tensor(3, 64, FP32, extra=1, at_end=True)
    assert last.last() == 0xFFFF
    commands.append(vec(fv.SCALE, 3, 64, 3, x=high, z=last))

    loads = [arena.load(lay), top.load(lay)]
    stores = [arena.store(lay), top.store(lay)]
    start(s)
    s.mark("vector operations")
    s.run(loads + commands + stores)
    return finish_nan(s)


# Quantization


def quant_rows(rng, fmt, cols):
    """Rows of FP32 values whose groups meet every rule of QUANT."""
    rows = []

    def row(values):
        rows.append(np.asarray(values, dtype=np.float32))

    base = lambda: (rng.standard_normal(cols) * 3).astype(np.float32)
    values = base()
    values[0:32] = 0.0
    values[3::7] = -0.0
    row(values)
    values = base()
    values[32:64] *= np.float32(2.0 ** -126)
    values[64:96] = 0.0
    values[64] = np.float32(2.0 ** -133)
    row(values)
    values = base()
    values[40] = np.nan
    values[96:] = np.float32(2.0 ** -121) * np.sign(values[96:])
    row(values)
    values = base()
    values[1] = np.inf
    values[70] = -np.inf
    values[65] = np.nan
    row(values)
    # Largest magnitude 127 gives scale 1, and halves round to even codes
    values = (np.arange(cols) % 32 - 15.5).astype(np.float32)
    values[0::32] = -127.0
    row(values)
    # The largest magnitude exactly 2^-120, which is not prescaled, and a subnormal group
    values = base() * np.float32(2.0 ** -122)
    values[5] = np.float32(2.0 ** -120)
    values[32:64] = (rng.integers(-8, 9, 32) * 2.0 ** -149).astype(np.float32)
    row(values)
    values = base() * np.float32(1e30)
    row(values)
    bits = np.array(rows).view(np.uint32)
    if fmt == BF16:
        # Truncation keeps the zeros, infinities, NaNs and powers of two of the rows
        return (bits >> 16).astype(np.uint16)
    return bits


@case
def vector_quant(seed):
    """QUANT of all-zero, tiny, NaN, infinite and partial groups, and DEQUANT back."""
    s = Session("vector_quant", seed)
    lay = fp.Layout(s, 0x0100_0000)
    rng = s.rng
    arena = Arena(s, 0x2000, 0x4000)
    commands = []
    for fmt, cols, extra in ((BF16, 100, 1), (FP32, 129, 0), (FP32, 33, 3), (BF16, 32, 2),
                             (FP32, 1, 1), (BF16, 64, 0)):
        values = quant_rows(rng, FP32, max(cols, 100))[:, :cols]
        if fmt == BF16:
            values = (values.view(np.uint32) >> 16).astype(np.uint16)
        rows = values.shape[0]
        groups = fv.ceil_div(cols, 32)
        x = arena.tensor(rows, cols, fmt, values=values, extra=extra)
        codes = arena.tensor(rows, cols, INT8, extra=(extra + 1) % 3)
        scales = arena.tensor(rows, cols, FP32, elements=groups, extra=extra)
        commands.append(vec(fv.QUANT, rows, cols, x=x, z=codes, z2=scales))
        for out_fmt in (BF16, FP32):
            back = arena.tensor(rows, cols, out_fmt, extra=1)
            commands.append(vec(fv.DEQUANT, rows, cols, x=codes, y=scales, z=back))

    # DEQUANT of every code, including -128, against scales of every kind
    codes = arena.tensor(4, 256, INT8, values=np.tile(np.arange(-128, 128, dtype=np.int8), (4, 1)))
    scale_values = random_values(rng, FP32, (4, 8), 0.05, 0.3)
    scales = arena.tensor(4, 256, FP32, elements=8, extra=2, values=scale_values)
    commands.append(vec(fv.DEQUANT, 4, 256, x=codes, y=scales, z=arena.like(codes, fmt=BF16)))
    commands.append(vec(fv.DEQUANT, 4, 256, x=codes, y=scales, z=arena.like(codes, fmt=FP32)))

    # A wide QUANT whose scale rows take several words, read back through one scale row
    wide = arena.tensor(3, 1000, FP32, values=random_values(rng, FP32, (3, 1000), 2.0, 0.01))
    wide_codes = arena.tensor(3, 1000, INT8, extra=1)
    wide_scales = arena.tensor(3, 1000, FP32, elements=32, extra=1)
    commands.append(vec(fv.QUANT, 3, 1000, x=wide, z=wide_codes, z2=wide_scales))
    one_scale = Tensor(wide_scales.base, 0, 3, 32, FP32)
    commands.append(vec(fv.DEQUANT, 3, 1000, x=wide_codes, y=one_scale,
                        z=arena.like(wide, fmt=FP32)))

    loads = [arena.load(lay)]
    stores = [arena.store(lay)]
    start(s)
    s.mark("vector quantization")
    s.run(loads + commands + stores)
    return finish_nan(s)


# Optimizer steps


OPTIMIZER_SETUPS = (
    ("SGD FP32", fv.SGD, dict(x=FP32, y=FP32, u=FP32)),
    ("SGD BF16 weights, FP32 momentum", fv.SGD, dict(x=BF16, y=BF16, u=FP32)),
    ("SGD BF16", fv.SGD, dict(x=BF16, y=BF16, u=BF16)),
    ("AdamW FP32", fv.ADAMW, dict(x=FP32, y=FP32, u=FP32, v=FP32)),
    ("AdamW BF16 weights, FP32 moments", fv.ADAMW, dict(x=BF16, y=BF16, u=FP32, v=FP32)),
    ("AdamW BF16", fv.ADAMW, dict(x=BF16, y=FP32, u=BF16, v=BF16)),
)
STEPS = 3
RATE, DECAY, MOMENTUM = 0.02, 0.01, 0.9
BETA1, BETA2, EPSILON = 0.9, 0.999, 1e-8


def adamw_float64(w, grads):
    m = np.zeros_like(w)
    v = np.zeros_like(w)
    for step, g in enumerate(grads, start=1):
        m = BETA1 * m + (1 - BETA1) * g
        v = BETA2 * v + (1 - BETA2) * g * g
        m_hat = m / (1 - BETA1 ** step)
        v_hat = v / (1 - BETA2 ** step)
        w = (1 - RATE * DECAY) * w - RATE * m_hat / (np.sqrt(v_hat) + EPSILON)
    return w


def sgd_float64(w, grads):
    m = np.zeros_like(w)
    for g in grads:
        m = MOMENTUM * m + DECAY * w + g
        w = w - RATE * m
    return w


@case
def vector_optim(seed):
    """SGD and AdamW over three steps, in place, on FP32 and BF16 operands."""
    s = Session("vector_optim", seed)
    lay = fp.Layout(s, 0x0100_0000)
    rng = s.rng
    arena = Arena(s, 0x3000, 0x2000)
    commands, checks = [], []
    for number, (title, op, formats) in enumerate(OPTIMIZER_SETUPS):
        rows, cols = (8, 100) if number % 2 else (5, 33)
        extra = number % 3
        w = arena.tensor(rows, cols, formats["x"], extra=extra,
                         values=random_values(rng, formats["x"], (rows, cols), 1.0, 0.0))
        moments = [arena.tensor(rows, cols, formats[name], extra=1,
                                values=np.zeros((rows, cols), dtype=np.uint8))
                   for name in ("u", "v") if name in formats]
        grads = [arena.tensor(rows, cols, formats["y"], extra=2,
                              values=random_values(rng, formats["y"], (rows, cols), 0.1, 0.0))
                 for _ in range(STEPS)]
        # Scalars at the top of the table for one setup of each kind
        p = 15 - fv.OPS[op][3] if number in (1, 4) else 0
        for step in range(1, STEPS + 1):
            if op == fv.SGD:
                scalars = fv.sgd_scalars(RATE, DECAY, MOMENTUM)
                tensors = dict(x=w, y=grads[step - 1], u=moments[0], z=w, z2=moments[0])
            else:
                scalars = fv.adamw_scalars(RATE, DECAY, BETA1, BETA2, EPSILON, step)
                tensors = dict(x=w, y=grads[step - 1], u=moments[0], v=moments[1], z=w,
                               z2=moments[0], z3=moments[1])
            words = [0] * 15
            words[p:p + len(scalars)] = scalars
            commands += [fm.param(words), vec(op, rows, cols, p, **tensors)]
        checks.append((title, op, w, grads))

    # One AdamW step into separate outputs, its scalars kept from the last PARAM
    w = checks[3][2]
    out = [arena.like(w, extra=2) for _ in range(3)]
    m0 = arena.like(w, values=random_values(rng, FP32, (w.rows, w.elements), 0.01, 0.0))
    v0 = arena.like(w, values=positive(random_values(rng, FP32, (w.rows, w.elements), 0.01,
                                                     0.0), FP32))
    commands.append(fm.param(fv.adamw_scalars(RATE, DECAY, BETA1, BETA2, EPSILON, 7) + [0] * 8))
    commands.append(vec(fv.ADAMW, w.rows, w.elements, x=w, y=checks[3][3][0], u=m0, v=v0,
                        z=out[0], z2=out[1], z3=out[2]))

    start(s)
    s.mark("optimizer steps")
    s.run([arena.load(lay)] + commands + [arena.store(lay)])

    # Weights after the steps against float64 updates from the same starting values
    s.errors = []
    for title, op, w, grads in checks:
        weights = float64_of_image(arena, w)
        g64 = [float64_of_image(arena, g) for g in grads]
        want = sgd_float64(weights, g64) if op == fv.SGD else adamw_float64(weights, g64)
        got = w.as_float(s.model)
        error = np.linalg.norm(got - want) / np.linalg.norm(want)
        bound = 2.0 ** -7 if w.fmt == BF16 else 2.0 ** -18
        if not error <= bound:
            raise fm.CaseError("%s off the float64 update by %.3g" % (title, error))
        s.errors.append(error)
    return finish_nan(s)


def float64_of_image(arena, tensor):
    """Values of a tensor as the arena image holds them before the run."""
    out = []
    size = fv.ELEMENT_BYTES[tensor.fmt]
    for r in range(tensor.rows):
        start_word = tensor.base + r * tensor.pitch - arena.base
        raw = arena.image[start_word:start_word + tensor.row_words].reshape(-1)
        out.append(raw[:tensor.elements * size].view(ELEMENT_DTYPE[tensor.fmt]))
    bits = np.array(out)
    if tensor.fmt == FP32:
        return bits.astype(np.uint32).view(np.float32).astype(np.float64)
    return fn.bf16_bits_to_f32(bits).astype(np.float64)


# Ordering against the other commands


def umem_tensor_of(matrix, rows, cols, fmt):
    """A matrix of the contraction layout seen as a vector operand."""
    return Tensor(matrix.base, matrix.pitch, rows, cols, fmt)


def extent_store(lay, s, tensor):
    """DMA_STORE of a tensor's whole extent, gaps included."""
    length = (tensor.last() - tensor.base + 1) * 16
    dram = lay.take_dram(length + 128) + 64
    prefill(s, dram, length)
    return fm.dma_store(dram, tensor.base, length)


@case
def vector_order(seed):
    """A contraction, an in-place SGD of its weights from a drained gradient, the same
    contraction again, and DMA commands right behind an AdamW, with no barrier between."""
    s = Session("vector_order", seed)
    lay = fp.Layout(s, 0x0100_0000)
    rng = s.rng
    M, K, N, J = 12, 24, 20, 16
    a_layout = "mk"
    if small_build():
        # Sixteen lanes take M-last A operands of at most 16 rows and 16 output columns
        M, K, N, J = 12, 16, 16, 16
        a_layout = "km"

    def a_operand(rows, cols, alloc_rows):
        """An A of rows x cols, stored as a_layout says."""
        shape = (rows, cols) if a_layout == "mk" else (cols, rows)
        return lay.matrix(fp.random_bf16(rng, shape), alloc_rows=alloc_rows)

    def a_float(matrix):
        return matrix.as_float() if a_layout == "mk" else matrix.as_float().T

    a, load_a = a_operand(M, K, 32)
    w, load_w = lay.matrix(fp.random_bf16(rng, (K, N)), alloc_rows=48)
    c, load_c = lay.output(16, N, True)
    plan = fp.plan_os(a, a_layout, w, "kn", c, row0=0, fp32=True)
    p_mat, load_p = a_operand(K, J, 48)
    q_mat, load_q = lay.matrix(fp.random_bf16(rng, (J, N)), alloc_rows=32)
    g_mat, load_g = lay.output(32, N, True)
    grad_plan = fp.plan_os(p_mat, a_layout, q_mat, "kn", g_mat, row0=64, fp32=True)

    arena = Arena(s, 0x8000, 0x2000)
    momentum = arena.tensor(K, N, FP32, extra=1, values=np.zeros((K, N), np.uint32))
    weights = umem_tensor_of(w, K, N, BF16)
    gradient = umem_tensor_of(g_mat, K, N, FP32)
    sgd = vec(fv.SGD, K, N, x=weights, y=gradient, u=momentum, z=weights, z2=momentum)

    # AdamW, a store of its first moment and a reload of its gradient straight behind it
    rows, cols = 6, 72
    w2 = arena.tensor(rows, cols, FP32, values=random_values(rng, FP32, (rows, cols), 1.0, 0.0))
    g2 = arena.tensor(rows, cols, BF16, extra=2,
                      values=random_values(rng, BF16, (rows, cols), 0.1, 0.0))
    m2 = arena.tensor(rows, cols, FP32, extra=1, values=np.zeros((rows, cols), np.uint32))
    v2 = arena.tensor(rows, cols, BF16, extra=3, values=np.zeros((rows, cols), np.uint16))
    new_grad = random_values(rng, BF16, (rows, cols), 0.1, 0.0)
    grad_source = lay.take_dram(new_grad.size * 2)
    s.place_bf16(grad_source, new_grad.reshape(-1))
    reload = fm.dma_load(grad_source, g2.base, cols * 2, counts=(rows, 1, 1),
                         umem_strides=(g2.pitch, 0, 0), dram_strides=(cols * 2, 0, 0))
    adamw = [vec(fv.ADAMW, rows, cols, x=w2, y=g2, u=m2, v=v2, z=w2, z2=m2, z3=v2)]

    loads = load_a + load_w + load_c + load_p + load_q + load_g + [arena.load(lay)]
    work = (grad_plan.commands + plan.commands + [lay.store(c)]
            + [fm.param(fv.sgd_scalars(0.05, 0.01, 0.9) + [0] * 12), sgd]
            + plan.commands + [lay.store(c)])
    work += [fm.param(fv.adamw_scalars(0.01, 0.01, 0.9, 0.999, 1e-8, 1) + [0] * 8)] + adamw
    work += [extent_store(lay, s, m2), reload]
    work += [fm.param(fv.adamw_scalars(0.01, 0.01, 0.9, 0.999, 1e-8, 2) + [0] * 8)] + adamw
    work += [extent_store(lay, s, m2), extent_store(lay, s, v2), arena.store(lay)]

    start(s)
    s.mark("vector ordering")
    s.run(loads + work)

    # The second contraction must see the updated weights
    grad_plan.expected = a_float(p_mat) @ q_mat.as_float()
    plan.expected = a_float(a) @ weights.as_float(s.model)
    s.errors = [grad_plan.check(s.model), plan.check(s.model)]
    return finish_nan(s)


# Illegal commands


def illegal_vectors(s):
    """(title, commands before, illegal VECTOR) in the order of the checks."""
    f32 = lambda base, pitch: (base, pitch, FP32)
    x, y, z = f32(0x7000, 4), f32(0x7100, 4), f32(0x7200, 4)
    three = dict(x=x, y=y, z=z)
    sgd = dict(x=x, y=y, u=f32(0x7300, 4), z=z, z2=f32(0x7400, 4))
    grad_int8 = fm.config(INT8 << 4)
    return [
        ("operation 15", [], fv.vector(15, 2, 16, **three)),
        ("operation 15 with reserved formats", [],
         fv.vector(15, 0, 16, x=(0x7000, 4, 3), y=(0x7100, 4, 3))),
        ("reserved X format", [], fv.vector(fv.ADD, 2, 16, x=(0x7000, 4, 3), y=y, z=z)),
        ("reserved format and rows 0", [], fv.vector(fv.ADD, 0, 16, x=x, y=(0x7100, 4, 3), z=z)),
        ("SGD weights in INT8", [], fv.vector(fv.SGD, 2, 16, **dict(sgd, x=(0x7000, 4, INT8)))),
        ("QUANT codes in BF16", [],
         fv.vector(fv.QUANT, 2, 16, x=x, z=(0x7200, 1, BF16), z2=(0x7300, 1, FP32))),
        ("DEQUANT codes in FP32", [],
         fv.vector(fv.DEQUANT, 2, 16, x=x, y=(0x7300, 1, FP32), z=z)),
        ("AdamW moment through a gradient class of INT8", [grad_int8],
         fv.vector(fv.ADAMW, 2, 16, x=x, y=y, u=(0x7300, 4, fm.FMT_GRAD), v=f32(0x7400, 4),
                   z=z, z2=f32(0x7500, 4), z3=f32(0x7600, 4))),
        ("rows 0", [], fv.vector(fv.ADD, 0, 16, **three)),
        ("columns 0", [], fv.vector(fv.ADD, 2, 0, **three)),
        ("rows 0 with overlapping outputs", [],
         fv.vector(fv.SGD, 0, 16, **dict(sgd, z2=z))),
        ("SGD scalars past P[14]", [], fv.vector(fv.SGD, 2, 16, 13, **sgd)),
        ("AXPY at scalar base 15", [], fv.vector(fv.AXPY, 2, 16, 15, **three)),
        ("output pitch below its row", [], fv.vector(fv.ADD, 2, 16, x=x, y=y, z=f32(0x7200, 3))),
        ("input past the top of the memory", [],
         fv.vector(fv.ADD, 2, 16, x=f32(0xFFF9, 4), y=y, z=z)),
        ("output past the top of the memory", [],
         fv.vector(fv.ADD, 3, 16, x=x, y=y, z=f32(0xFFF4, 5))),
        ("output past the top with overlap", [],
         fv.vector(fv.ADD, 2, 16, x=x, y=y, z=f32(0x7002, 0xFFFF))),
        ("output over part of an input", [], fv.vector(fv.ADD, 2, 16, x=x, y=y, z=f32(0x7102, 4))),
        ("output rows between the rows of an input", [],
         fv.vector(fv.ADD, 2, 16, x=f32(0x7000, 8), y=y, z=f32(0x7004, 8))),
        ("in-place output at another pitch", [],
         fv.vector(fv.ADD, 2, 16, x=x, y=y, z=f32(0x7000, 5))),
        ("in-place output in another format", [],
         fv.vector(fv.COPY, 2, 16, x=x, z=(0x7000, 4, BF16))),
        ("two outputs overlap", [], fv.vector(fv.SGD, 2, 16, **dict(sgd, z2=f32(0x7203, 4)))),
        ("QUANT scales over its codes", [],
         fv.vector(fv.QUANT, 2, 16, x=x, z=(0x7200, 1, INT8), z2=(0x7201, 1, FP32))),
    ]


@case
def vector_illegal(seed):
    """Every illegal VECTOR code behind a dependent chain, each after a reset."""
    s = Session("vector_illegal", seed)
    lay = fp.Layout(s, 0x0100_0000)
    rng = s.rng
    first = True
    for title, before, words in illegal_vectors(s):
        if not first:
            s.reset()
        first = False
        s.mark("illegal VECTOR: " + title)
        start(s, fm.IRQ_ERROR, tail=s.head)
        # A load, a VECTOR on what it loads and a store of the VECTOR's output, all
        # still issued, then the illegal command and a store that must not run
        arena = Arena(s, 0x6000, 0x100)
        source = arena.tensor(3, 40, BF16, values=random_values(rng, BF16, (3, 40)), extra=1)
        result = arena.tensor(3, 40, FP32, extra=2)
        chain = [arena.load(lay), vec(fv.COPY, 3, 40, x=source, z=result),
                 extent_store(lay, s, result)]
        late = extent_store(lay, s, source)
        s.push(chain + before + [words, late])
        s.kick()
        assert s.model.reg["ERR_CODE"] != 0, title
        # The late store never runs, so its DRAM keeps the old bytes
        target = fm.Dma(late)
        s.model.dram_suspect.append((target.dram, target.row_bytes))
        wait_stop(s)
    s.end()
    return s


# NaN reports


@case
def vector_nan(seed):
    """NAN_INDEX of the first VECTOR that stores a NaN, the interrupt, and issue going on."""
    s = Session("vector_nan", seed)
    lay = fp.Layout(s, 0x0100_0000)
    rng = s.rng
    arena = Arena(s, 0x4000, 0x800)
    nan_row = f32_array([[1.0, np.nan, -2.0, np.inf, 0.0, -1.0, 3.0, 4.0]])
    x = arena.tensor(1, 8, FP32, values=nan_row)
    y = arena.tensor(1, 8, FP32, values=f32_array([[1, 2, 3, 4, 5, 6, 7, 8]]))
    quiet = [
        # Nothing here has a NaN result
        vec(fv.COPY, 1, 8, x=y, z=arena.tensor(1, 8, INT8)),
        vec(fv.MAX, 1, 8, x=y, y=y, z=arena.like(y)),
        vec(fv.QUANT, 1, 8, x=y, z=arena.tensor(1, 8, INT8),
            z2=arena.tensor(1, 8, FP32, elements=1)),
    ]
    negative = arena.tensor(1, 8, BF16, values=bf16_array([[4, -1, 9, 16, 0, 1, 2, 3]]))
    first = vec(fv.SQRT, 1, 8, x=negative, z=arena.like(negative))
    later = [
        vec(fv.ADD, 1, 8, x=x, y=y, z=arena.like(x)),
        vec(fv.QUANT, 1, 8, x=x, z=arena.tensor(1, 8, INT8),
            z2=arena.tensor(1, 8, FP32, elements=1)),
    ]
    zeros = arena.tensor(1, 8, FP32, values=np.zeros((1, 8), np.uint32))
    # 0 / 0 stored to INT8 is code 0 and still counts as a NaN result
    divide = vec(fv.DIV, 1, 8, x=zeros, y=zeros, z=arena.tensor(1, 8, INT8))
    quant = vec(fv.QUANT, 1, 8, x=x, z=arena.tensor(1, 8, INT8),
                z2=arena.tensor(1, 8, FP32, elements=1))
    load = arena.load(lay)
    store = arena.store(lay)
    start(s, fm.IRQ_BARRIER | fm.IRQ_NAN)
    s.mark("VECTOR commands without NaN")
    s.run([load] + quiet)
    s.read("STATUS", 0, fm.STATUS_NAN_SEEN)
    s.read("IRQ_STATUS", 0, fm.IRQ_NAN)

    s.mark("first NaN from a square root, more behind it")
    s.push([first] + later)
    first_index = s.head - 3
    s.kick()
    s.wait_irq(20000)
    assert s.model.reg["NAN_INDEX"] == first_index
    s.read("IRQ_STATUS", fm.IRQ_NAN, fm.IRQ_NAN)
    s.read("NAN_INDEX")
    s.poll("STATUS", fm.STATUS_IDLE, fm.STATUS_IDLE, 20000)
    s.read("NAN_INDEX")
    s.read("STATUS", fm.STATUS_NAN_SEEN, fm.STATUS_NAN_SEEN)
    s.write("IRQ_STATUS", fm.IRQ_NAN)
    s.model.reg["IRQ_STATUS"] &= ~fm.IRQ_NAN
    s.read("IRQ_STATUS", 0, fm.IRQ_NAN)

    # Issue goes on after the NaN, and a later NaN sets the bit but not the index
    s.mark("issue goes on")
    # The NaN interrupt of the divide comes before the barrier, so poll for it
    s.run([divide, store], irq=False)
    s.read("NAN_INDEX", first_index)
    s.read("IRQ_STATUS", fm.IRQ_NAN, fm.IRQ_NAN)
    s.write("IRQ_STATUS", fm.IRQ_NAN)
    s.model.reg["IRQ_STATUS"] &= ~fm.IRQ_NAN

    # After a reset, a NaN scale alone is the first NaN
    s.reset()
    s.mark("NaN scale after reset")
    start(s, fm.IRQ_BARRIER | fm.IRQ_NAN, tail=s.head)
    s.read("NAN_INDEX", 0)
    s.push([fm.nop(), quant, store])
    s.push([fm.barrier(irq=True)])
    s.kick()
    s.wait_irq(20000)
    s.poll("BARRIER_COUNT", 0xFFFFFFFF, s.model.reg["BARRIER_COUNT"], 20000)
    s.read("NAN_INDEX", s.head - 3)
    s.read("IRQ_STATUS", fm.IRQ_NAN | fm.IRQ_BARRIER, fm.IRQ_NAN | fm.IRQ_BARRIER)
    s.write("IRQ_STATUS", fm.IRQ_NAN | fm.IRQ_BARRIER)
    s.model.reg["IRQ_STATUS"] = 0
    return finish_nan(s)


# Whole beats


@case
def vector_beat_copy(seed):
    """COPY of the FP32 values 1 to 32 in one row, exactly one beat, and a store of the
    result."""
    s = Session("vector_beat_copy", seed)
    lay = fp.Layout(s, 0x0100_0000)
    values = np.arange(1, 33, dtype=np.float32)
    source = lay.take_dram(128)
    s.place(source, values.view(np.uint8))
    target = lay.take_dram(256) + 64
    prefill(s, target, 128)
    x = Tensor(0x100, 8, 1, 32, FP32)
    z = Tensor(0x200, 8, 1, 32, FP32)
    start(s)
    s.mark("COPY of one FP32 row of 32 columns")
    s.run([fm.dma_load(source, x.base, 128), vec(fv.COPY, 1, 32, x=x, z=z),
           fm.dma_store(target, z.base, 128)])
    if not np.array_equal(z.read(s.model), f32_array([values])):
        raise fm.CaseError("the model's copy differs from its input")
    return finish(s)


# Every operation on rows of two or three beats, the last one short: (operation,
# columns, formats)
BEAT_ROWS = 3
BEAT_COMMANDS = (
    (fv.COPY, 45, dict(x=FP32, z=INT8)),
    (fv.ADD, 40, dict(x=BF16, y=INT8, z=FP32)),
    (fv.SUB, 33, dict(x=FP32, y=BF16, z=BF16)),
    (fv.MUL, 50, dict(x=FP32, y=FP32, z=FP32)),
    (fv.FMA, 63, dict(x=BF16, y=FP32, u=INT8, z=FP32)),
    (fv.MIN, 77, dict(x=FP32, y=BF16, z=BF16)),
    (fv.MAX, 41, dict(x=BF16, y=BF16, z=INT8)),
    (fv.SCALE, 57, dict(x=FP32, z=FP32)),
    (fv.AXPY, 70, dict(x=FP32, y=BF16, z=FP32)),
    (fv.DIV, 45, dict(x=FP32, y=FP32, z=FP32)),
    (fv.SQRT, 36, dict(x=BF16, z=FP32)),
    (fv.QUANT, 77, dict(x=FP32, z=INT8, z2=FP32)),
    (fv.DEQUANT, 70, dict(x=INT8, y=FP32, z=BF16)),
    (fv.SGD, 45, dict(x=FP32, y=BF16, u=FP32, z=FP32, z2=FP32)),
    (fv.ADAMW, 40, dict(x=BF16, y=FP32, u=FP32, v=FP32, z=BF16, z2=FP32, z3=FP32)),
)
BEAT_NAN = {FP32: 0xFFC00001, BF16: 0xFFC1}


def quant_peaks(rng, rows, cols):
    """FP32 rows whose largest magnitude in each whole group of 32 lies in columns 24 to
    31 of the group, and past column 7 of a short last group."""
    values = (rng.standard_normal((rows, cols)) * 3).astype(np.float32)
    for r in range(rows):
        for first in range(0, cols, 32):
            width = min(32, cols - first)
            if width == 32:
                offset = 24 + (r + first // 32) % 8
            else:
                offset = 8 + r % (width - 8)
            peak = np.abs(values[r, first:first + width]).max() * 1.5 + 1.0
            values[r, first + offset] = peak if (r + first // 32) % 2 else -peak
    return values.view(np.uint32)


def beat_command(s, arena, op, cols, formats):
    """One VECTOR whose results hold a NaN only in a column at position 8 to 31 of its
    beat."""
    rng = s.rng
    rows = BEAT_ROWS
    groups = fv.ceil_div(cols, 32)
    late = [c for c in range(cols) if c % 32 >= 8]
    nan_row, nan_col = op % rows, late[(11 * op) % len(late)]
    scale = input_scale(op, formats["z"])
    tensors = {}
    for name in fv.OPS[op][1]:
        fmt = formats[name]
        if op == fv.QUANT:
            values = quant_peaks(rng, rows, cols)
        elif op == fv.DEQUANT and name == "x":
            # No zero codes, but one, under an infinite scale, gives 0 * inf
            values = (rng.integers(1, 128, (rows, cols))
                      * rng.choice((-1, 1), (rows, cols))).astype(np.int8)
            values[nan_row, nan_col] = 0
        elif op == fv.DEQUANT:
            values = random_values(rng, FP32, (rows, groups), 0.05, 0.0)
            values[nan_row, nan_col // 32] = 0x7F800000
            tensors[name] = arena.tensor(rows, cols, fmt, elements=groups, values=values)
            continue
        else:
            values = random_values(rng, fmt, (rows, cols), scale, 0.0)
            if (op == fv.SQRT and name == "x") or name == "v":
                values = positive(values, fmt)
        if name == "x" and op != fv.DEQUANT:
            values[nan_row, nan_col] = BEAT_NAN[fmt]
        tensors[name] = arena.tensor(rows, cols, fmt, values=values, extra=1)
    for name in fv.OPS[op][2]:
        elements = groups if op == fv.QUANT and name == "z2" else cols
        tensors[name] = arena.tensor(rows, cols, formats[name], elements=elements)
    p = {fv.ADAMW: B2B_ADAMW_P, fv.SGD: B2B_SGD_P, fv.SCALE: B2B_SCALE_P,
         fv.AXPY: B2B_SCALE_P}.get(op, 0)
    return vec(op, rows, cols, p, **tensors)


@case
def vector_beat_ops(seed):
    """Every operation on rows of more than one beat with a short last beat, each with a
    NaN at column 8 or above of a beat, and QUANT groups whose largest magnitude lies in
    columns 24 to 31."""
    s = Session("vector_beat_ops", seed)
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x0800, 0x1000)
    commands = [(fv.OPS[op][0], beat_command(s, arena, op, cols, formats))
                for op, cols, formats in BEAT_COMMANDS]
    start(s)
    s.mark("operands and scalars")
    s.run([arena.load(lay), b2b_params(s.rng)])
    for number, (name, words) in enumerate(commands):
        s.mark("%s on rows of more than one beat" % name)
        s.run([words])
        if not s.model.vector_log[-1]["nan"]:
            raise fm.CaseError("%s stores no NaN" % name)
        if number == 0:
            s.read("STATUS", fm.STATUS_NAN_SEEN, fm.STATUS_NAN_SEEN)
        s.read("NAN_INDEX")
        s.read("IRQ_STATUS", fm.IRQ_NAN, fm.IRQ_NAN)
        s.write("IRQ_STATUS", fm.IRQ_NAN)
        s.model.reg["IRQ_STATUS"] &= ~fm.IRQ_NAN
    s.mark("results")
    s.run([arena.store(lay)])
    return finish_nan(s)


# Abort and reset in the middle of a VECTOR


LONG_ROWS, LONG_COLS = 64, 1024
# The long VECTOR of a build with fewer engines, whose unified memory of 8,192 words or
# less cannot hold 64 rows. 20 rows still take 2,560 port accesses.
SMALL_LONG_ROWS = 20


def long_vector(s, arena, rows=LONG_ROWS):
    """An FMA of 128 port accesses a row: broadcast FP32 rows, INT8 rows and a BF16 output."""
    rng = s.rng
    row_x = arena.tensor(1, LONG_COLS, FP32, values=random_values(rng, FP32, (1, LONG_COLS)))
    row_u = arena.tensor(1, LONG_COLS, FP32, values=random_values(rng, FP32, (1, LONG_COLS)))
    y = arena.tensor(rows, LONG_COLS, INT8, values=random_values(rng, INT8, (rows, LONG_COLS)))
    z = arena.tensor(rows, LONG_COLS, BF16)
    x = Tensor(row_x.base, 0, rows, LONG_COLS, FP32)
    u = Tensor(row_u.base, 0, rows, LONG_COLS, FP32)
    return vec(fv.FMA, rows, LONG_COLS, x=x, y=y, u=u, z=z), y


def outcomes(s, words):
    """The words a VECTOR writes, as they are before it and as it leaves them."""
    scratch = fm.Model()
    scratch.umem.data = s.model.umem.data.copy()
    scratch.umem.unknown = s.model.umem.unknown.copy()
    scratch.params = list(s.model.params)
    decoded = fv.Vector(words, s.model.resolve)
    addresses = decoded.written_words()
    before = s.model.umem.data[addresses].copy()
    fv.execute(scratch, decoded)
    return addresses, before, scratch.umem.data[addresses].copy()


def either_in_store(s, arena, cut):
    """Each word that the cut-short VECTOR writes holds its old or its new value in the
    store of the arena."""
    addresses, before, after = cut
    for address, old, new in zip(addresses, before, after):
        s.either_word(arena.dram + (int(address) - arena.base) * 16, old, new)


@case
def vector_abort(seed):
    """Abort in the middle of a long VECTOR with DMA traffic: nothing lands after it."""
    s = Session("vector_abort", seed)
    rows = SMALL_LONG_ROWS if small_build() else LONG_ROWS
    # In a smaller build the arena aliases onto word 0, so the copy goes above it
    lay = fp.Layout(s, 0x0100_0000, umem_base=0x1400 if small_build() else 0x0400)
    rng = s.rng
    arena = Arena(s, 0x6000, 0x7000)
    long_words, long_input = long_vector(s, arena, rows)
    small = arena.tensor(4, 40, FP32, values=random_values(rng, FP32, (4, 40)))
    queued = vec(fv.SQRT, 4, 40, x=small, z=arena.like(small, extra=1))
    after_x = arena.tensor(3, 50, BF16, values=random_values(rng, BF16, (3, 50)))
    after_y = arena.tensor(3, 50, FP32, values=random_values(rng, FP32, (3, 50)))
    after = vec(fv.SUB, 3, 50, x=after_x, y=after_y, z=arena.like(after_x, extra=2))
    overwrite_source = lay.take_dram(rows * LONG_COLS)
    s.place(overwrite_source, s.random_bytes(rows * LONG_COLS))
    overwrite = fm.dma_load(overwrite_source, long_input.base, rows * LONG_COLS)

    start(s, fm.IRQ_BARRIER | fm.IRQ_ABORT_DONE)
    s.mark("operands")
    s.run([arena.load(lay)])

    # The queued VECTOR waits for the long one in the vector queue, and the load into
    # the long one's input waits for it to retire, so neither may write anything
    early_load, early_store, _ = copy_job(s, lay, 8192, rows=4)
    cut = outcomes(s, long_words)
    batch = [early_load, early_store, long_words, queued, overwrite]
    s.mark("abort in a long VECTOR")
    s.kick_unfinished(batch)
    for words in (early_load, early_store, long_words):
        s.forget_writes(words)
    # The store of the copy starts once its load has landed. The VECTOR's port accesses
    # (8,192, or 2,560 in a smaller build) outlast that, so the abort lands inside it.
    s.abort_when(writes=2, timeout=4000)
    recover_from_abort(s, 2000, nan=None)

    s.mark("run after abort")
    store = arena.store(lay)
    s.run([after, store])
    either_in_store(s, arena, cut)
    return finish_nan(s)


@case
def vector_reset(seed):
    """Reset in the middle of a long VECTOR, then a VECTOR fetched in the first cycle
    that software can enable after it."""
    s = Session("vector_reset", seed)
    lay = fp.Layout(s, 0x0100_0000)
    rng = s.rng
    arena = Arena(s, 0x6000, 0x7000)
    long_words, _ = long_vector(s, arena, SMALL_LONG_ROWS if small_build() else LONG_ROWS)
    a = arena.tensor(5, 70, FP32, values=random_values(rng, FP32, (5, 70)))
    b = arena.tensor(5, 70, BF16, values=random_values(rng, BF16, (5, 70)))
    first = vec(fv.ADD, 5, 70, x=a, y=b, z=arena.like(a, extra=1))
    again = vec(fv.MUL, 5, 70, x=a, y=b, z=arena.like(b, extra=2))

    start(s)
    s.mark("operands")
    s.run([arena.load(lay)])

    cut = outcomes(s, long_words)
    s.mark("reset in a long VECTOR")
    s.kick_unfinished([long_words])
    s.forget_writes(long_words)
    s.idle(1200)
    s.reset(3)

    # The ring is back at base 0 with one slot, so the VECTOR sits at address 0
    s.write("RING_HEAD", 1)
    s.write("CTRL", 1)
    s.place(0, fm.command_bytes(first))
    s.model.reg["RING_HEAD"] = 1
    s.model.reg["CTRL"] = 1
    s.model.run_ring()
    s.poll("RING_TAIL", 0xFFFFFFFF, 1, 3000)
    s.poll("STATUS", fm.STATUS_IDLE, fm.STATUS_IDLE, 20000)
    s.read("ERR_CODE")
    s.write("CTRL", 0)
    s.write("IRQ_ENABLE", fm.IRQ_BARRIER)
    s.model.reg["IRQ_ENABLE"] = fm.IRQ_BARRIER

    s.mark("run after reset")
    s.ring_setup(tail=s.head)
    s.enable()
    store = arena.store(lay)
    s.run([again, store])
    either_in_store(s, arena, cut)
    return finish_nan(s)


# Commands back to back


def b2b_session(name, seed, **kwargs):
    """A session with the vector-unit monitor and without the burst monitor."""
    import fnp_watch as fw
    s = fw.WatchSession(name, seed, **kwargs)
    s.burst_watch = False
    return s


# Scalars of the back-to-back cases: AdamW from P[0], SGD from P[7], SCALE and AXPY P[10]
B2B_ADAMW_P, B2B_SGD_P, B2B_SCALE_P = 0, 7, 10


def b2b_params(rng):
    words = fv.adamw_scalars(1e-3, 0.01, 0.9, 0.999, 1e-8, 4) + fv.sgd_scalars(0.05, 0.01, 0.9)
    words.append(int(f32_array([rng.standard_normal() * 2])[0]))
    return fm.param(words + [0] * (15 - len(words)))


def b2b_command(s, arena, op, rows, cols, formats, in_place=False, inputs=None):
    """One VECTOR on new tensors, or on given input tensors, with its outputs new or in
    place of its inputs."""
    rng = s.rng
    names = fv.OPS[op][1]
    tensors = dict(inputs or {})
    for i, name in enumerate(names):
        if name in tensors:
            continue
        fmt = formats.get(name, formats.get("in", FP32))
        if op == fv.DEQUANT and name == "y":
            tensors[name] = arena.tensor(rows, cols, FP32, elements=fv.ceil_div(cols, 32),
                                         values=random_values(rng, FP32,
                                                              (rows, fv.ceil_div(cols, 32)),
                                                              0.05, 0.0), extra=i % 2)
            continue
        values = random_values(rng, fmt, (rows, cols), 0.1 if name == "y" else 1.5, 0.02)
        if name == "v":
            values = positive(values, fmt)
        tensors[name] = arena.tensor(rows, cols, fmt, values=values, extra=i % 3)
    sources = (("z", "x"), ("z2", "u"), ("z3", "v"))
    for out, source in sources[:len(fv.OPS[op][2])]:
        fmt = formats.get(out, formats.get("out", FP32))
        if op == fv.QUANT and out == "z2":
            tensors[out] = arena.tensor(rows, cols, FP32, elements=fv.ceil_div(cols, 32), extra=1)
        elif in_place and source in tensors and tensors[source].fmt == fmt:
            tensors[out] = tensors[source]
        else:
            tensors[out] = arena.tensor(rows, cols, fmt, extra=(rows + cols) % 3)
    p = {fv.ADAMW: B2B_ADAMW_P, fv.SGD: B2B_SGD_P, fv.SCALE: B2B_SCALE_P,
         fv.AXPY: B2B_SCALE_P}.get(op, 0)
    return vec(op, rows, cols, p, **tensors), tensors


# Eight independent commands of the throughput figure: (operation, rows, columns,
# formats, in place). Six are 1 to 4 beats tall and 1 to 32 columns wide, two larger.
B2B_PERF_COMMANDS = (
    (fv.ADD, 4, 32, dict(x=FP32, y=BF16, out=FP32), False),
    (fv.AXPY, 32, 256, dict(x=FP32, y=FP32, out=FP32), False),
    (fv.QUANT, 3, 20, dict(x=BF16, z=INT8), False),
    (fv.FMA, 2, 17, dict(x=BF16, y=BF16, u=FP32, out=BF16), False),
    (fv.SQRT, 1, 32, dict(x=FP32, out=FP32), True),
    (fv.SGD, 16, 256, dict(x=BF16, y=BF16, u=BF16, z=BF16, z2=BF16), True),
    (fv.ADAMW, 4, 32, dict(x=FP32, y=FP32, u=FP32, v=FP32, z=FP32, z2=FP32, z3=FP32), True),
    (fv.DIV, 3, 9, dict(x=BF16, y=BF16, out=INT8), False),
)


def b2b_window(s, label, commands):
    """CYCLES from a counter clear to a barrier behind the commands."""
    from perf_cases import CTRL_COUNTER_CLEAR, CTRL_ENABLE
    s.push(list(commands) + [fm.barrier(irq=True)])
    s.write("CTRL", CTRL_ENABLE | CTRL_COUNTER_CLEAR)
    budget = s.kick()
    s.wait_irq(budget)
    s.print_counter("CYCLES", label + "_cycles")
    s.read("IRQ_STATUS", fm.IRQ_BARRIER, fm.IRQ_BARRIER)
    s.write("IRQ_STATUS", fm.IRQ_BARRIER)
    s.model.reg["IRQ_STATUS"] &= ~fm.IRQ_BARRIER
    s.read("BARRIER_INDEX")
    s.read("ERR_CODE")


@case
def perf_vector_b2b(seed):
    """Eight independent VECTOR commands of mixed operations back to back, against the
    sum of their port-bound counts."""
    from perf_cases import resident_session, vector_window
    s = resident_session("perf_vector_b2b", seed)
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x1000, 0xE000)
    commands = []
    for op, rows, cols, formats, in_place in B2B_PERF_COMMANDS:
        words, _ = b2b_command(s, arena, op, rows, cols, formats, in_place)
        commands.append(words)
    start(s)
    s.mark("perf_vector_b2b operands")
    s.run([arena.load(lay), b2b_params(s.rng)])
    # The baseline is one NOP and the barrier in one fetch burst. Eight NOPs would
    # wait for three fetch bursts, which the VECTOR commands overlap with their work.
    s.mark("perf_vector_b2b baseline")
    vector_window(s, "baseline", fm.nop())
    s.mark("perf_vector_b2b vectors")
    first = len(s.model.vector_log)
    b2b_window(s, "vector", commands)
    log = s.model.vector_log[first:]
    s.figure("b2b_commands", len(log))
    s.figure("b2b_accesses", sum(entry["accesses"] for entry in log))
    s.figure("b2b_largest", max(entry["accesses"] for entry in log))
    s.run([arena.store(lay)])
    return finish_nan(s)


# Measured batches of eight commands, each judged against its own sum of port-bound
# counts. An alternating batch is (label, first operation, second operation, rows, formats
# of each), 32 columns wide.
ALT_COLS, ALT_PAIRS = 32, 4
ALT_QUANT = (fv.QUANT, dict(x=BF16, z=INT8))
ALT_ADAMW = (fv.ADAMW, dict(x=FP32, y=FP32, u=FP32, v=FP32, z=FP32, z2=FP32, z3=FP32))
ALT_SGD = (fv.SGD, dict(x=FP32, y=FP32, u=FP32, z=FP32, z2=FP32))
ALT_SQRT = (fv.SQRT, dict(x=FP32, out=FP32))
ALT_COPY = (fv.COPY, dict(x=FP32, out=FP32))
ALT_BATCHES = (
    ("quant_adamw_4", ALT_QUANT, ALT_ADAMW, 4),
    ("adamw_sgd_4", ALT_ADAMW, ALT_SGD, 4),
    ("sqrt_adamw_4", ALT_SQRT, ALT_ADAMW, 4),
    ("quant_adamw_1", ALT_QUANT, ALT_ADAMW, 1),
)
# A mixed batch is a label and eight (operation and formats, rows, columns), here 286
# accesses. Its SQRT becomes the oldest command in the unit while the ADAMW commands are
# still being walked, and a walker that takes it then leaves the last ADAMW behind the
# SQRT, the COPY and the QUANT.
ALT_MIXED = (
    ("mixed_sqrt_adamw", (
        (ALT_QUANT, 2, 16),
        (ALT_ADAMW, 2, 29),
        (ALT_SQRT, 6, 121),
        (ALT_ADAMW, 1, 12),
        (ALT_COPY, 4, 13),
        (ALT_ADAMW, 2, 387),
        (ALT_QUANT, 1, 74),
        (ALT_ADAMW, 2, 27),
    )),
)
# The memory latency of the case. With 250 cycles the fetcher brings about one command
# every 31 cycles (architecture document, "Where planned contractions wait"), slower
# than these commands run, so the window would measure the command fetch.
ALT_LATENCY = 2


def alt_command(s, arena, op, rows, formats, cols=ALT_COLS):
    """One command of a measured batch on new tensors, its outputs apart from its
    inputs. SQRT gets inputs of positive sign."""
    inputs = None
    if op == fv.SQRT:
        values = positive(random_values(s.rng, FP32, (rows, cols), 1.5, 0.02), FP32)
        inputs = dict(x=arena.tensor(rows, cols, FP32, values=values))
    words, _ = b2b_command(s, arena, op, rows, cols, formats, inputs=inputs)
    return words


@case
def perf_vector_alt(seed):
    """Eight independent VECTOR commands back to back, five such batches, each against
    the sum of its port-bound counts. Four alternate two operations: QUANT and ADAMW
    of 4 x 32, ADAMW and SGD of 4 x 32, SQRT and ADAMW of 4 x 32, QUANT and ADAMW of
    1 x 32. The fifth mixes QUANT 2 x 16, ADAMW 2 x 29, SQRT 6 x 121, ADAMW 1 x 12,
    COPY 4 x 13, ADAMW 2 x 387, QUANT 1 x 74 and ADAMW 2 x 27. QUANT takes BF16 and
    writes INT8 codes and FP32 scales, every other operand is FP32."""
    from perf_cases import resident_session, vector_window
    s = resident_session("perf_vector_alt", seed, latency=ALT_LATENCY)
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x1000, 0xE000)
    batches = []
    for label, first, second, rows in ALT_BATCHES:
        commands = []
        for _ in range(ALT_PAIRS):
            for op, formats in (first, second):
                commands.append(alt_command(s, arena, op, rows, formats))
        batches.append((label, commands))
    for label, plan in ALT_MIXED:
        commands = [alt_command(s, arena, op, rows, formats, cols)
                    for (op, formats), rows, cols in plan]
        batches.append((label, commands))
    start(s)
    s.mark("perf_vector_alt operands")
    s.run([arena.load(lay), b2b_params(s.rng)])
    s.mark("perf_vector_alt baseline")
    vector_window(s, "baseline", fm.nop())
    for label, commands in batches:
        # Every batch starts at a slot of the same place in a fetch burst of four
        pad = -(s.head + 1) % 4
        if pad:
            s.run([fm.nop()] * pad)
        s.mark("perf_vector_alt " + label)
        first = len(s.model.vector_log)
        b2b_window(s, label + "_vector", commands)
        log = s.model.vector_log[first:]
        s.figure(label + "_commands", len(log))
        s.figure(label + "_accesses", sum(entry["accesses"] for entry in log))
        s.figure(label + "_largest", max(entry["accesses"] for entry in log))
        s.figure(label + "_ops", "/".join(fv.OPS[entry["op"]][0] for entry in log))
    s.run([arena.store(lay)])
    return finish_nan(s)


# Random mixes of dependent and independent commands


MIX_GROUPS = ((2, 40), (4, 16), (1, 100), (3, 64), (2, 7))
MIX_SLOTS = 5
MIX_ELEMENTWISE = (fv.COPY, fv.ADD, fv.SUB, fv.MUL, fv.FMA, fv.MIN, fv.MAX, fv.SCALE, fv.AXPY,
                   fv.DIV, fv.SQRT)


class MixGroup:
    """Slots of one shape that commands read and overwrite, so that later commands
    depend on earlier ones by reading their outputs and by overwriting their inputs."""

    def __init__(self, s, arena, rows, cols):
        self.rows = rows
        self.cols = cols
        self.slots = []
        for number in range(MIX_SLOTS):
            fmt = (BF16, FP32, INT8, FP32, BF16)[number]
            values = random_values(s.rng, fmt, (rows, cols), 2.0, 0.03)
            tensor = arena.tensor(rows, cols, FP32, extra=number % 3)
            arena.fill(Tensor(tensor.base, tensor.pitch, rows, cols, fmt), values)
            self.slots.append([tensor, fmt])

    def tensor(self, slot):
        tensor, fmt = self.slots[slot]
        return Tensor(tensor.base, tensor.pitch, self.rows, self.cols, fmt)


def mix_command(s, group):
    """A random legal VECTOR on the slots of a group."""
    rng = s.rng
    float_slots = [i for i in range(MIX_SLOTS) if group.slots[i][1] != INT8]
    if rng.random() < 0.15 and len(float_slots) >= 4:
        op = fv.ADAMW if rng.random() < 0.5 else fv.SGD
        picks = [int(i) for i in rng.choice(float_slots, 4, replace=False)]
        names = fv.OPS[op][1]
        tensors = {name: group.tensor(picks[k]) for k, name in enumerate(names)}
        tensors["z"], tensors["z2"] = tensors["x"], tensors["u"]
        if op == fv.ADAMW:
            tensors["z3"] = tensors["v"]
        p = B2B_ADAMW_P if op == fv.ADAMW else B2B_SGD_P
        return vec(op, group.rows, group.cols, p, **tensors)
    op = int(rng.choice(MIX_ELEMENTWISE))
    names = fv.OPS[op][1]
    inputs = [int(rng.integers(MIX_SLOTS)) for _ in names]
    out_fmt = int(rng.choice((BF16, FP32, INT8)))
    tensors = {name: group.tensor(slot) for name, slot in zip(names, inputs)}
    if rng.random() < 0.3 and group.slots[inputs[0]][1] == out_fmt:
        out = inputs[0]
        for name, slot in zip(names, inputs):
            if slot == out and name != "x":
                tensors[name] = tensors["x"]
    else:
        free = [i for i in range(MIX_SLOTS) if i not in inputs]
        if not free:
            return None
        out = int(rng.choice(free))
    group.slots[out][1] = out_fmt
    tensors["z"] = group.tensor(out)
    p = B2B_SCALE_P if fv.OPS[op][3] else 0
    return vec(op, group.rows, group.cols, p, **tensors)


@case
def vector_b2b_mix(seed):
    """Random sequences of VECTOR commands on shared tensors with no barrier between,
    each reading earlier outputs, overwriting earlier inputs or independent."""
    s = b2b_session("vector_b2b_mix", seed)
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x2000, 0x3000)
    groups = [MixGroup(s, arena, rows, cols) for rows, cols in MIX_GROUPS]
    start(s)
    s.mark("operands")
    s.run([arena.load(lay), b2b_params(s.rng)])
    for sequence in range(3):
        commands = []
        while len(commands) < 24:
            words = mix_command(s, groups[int(s.rng.integers(len(groups)))])
            if words is None:
                continue
            if fv.Vector(words, s.model.resolve).illegal():
                raise fm.CaseError("mix command %d is illegal" % len(commands))
            commands.append(words)
        s.mark("random VECTOR sequence %d" % sequence)
        s.run(commands)
    s.run([arena.store(lay)])
    return finish_nan(s)


@case
def vector_chain(seed):
    """A dependent chain with no barrier between: every command reads the output of the
    one before it, some in place, through every format."""
    s = b2b_session("vector_chain", seed)
    lay = fp.Layout(s, 0x0100_0000)
    rng = s.rng
    arena = Arena(s, 0x2000, 0x4000)
    chains = []
    for rows, cols in ((3, 45), (8, 200), (1, 5)):
        steps = [
            (fv.COPY, dict(x=BF16, out=FP32), False),
            (fv.ADD, dict(y=BF16, out=FP32), True),
            (fv.MUL, dict(y=FP32, out=BF16), False),
            (fv.SCALE, dict(out=BF16), True),
            (fv.FMA, dict(y=BF16, u=FP32, out=FP32), False),
            (fv.QUANT, dict(z=INT8), False),
            (fv.DEQUANT, dict(out=FP32), False),
            (fv.AXPY, dict(y=FP32, out=FP32), True),
            (fv.MAX, dict(y=BF16, out=BF16), False),
            (fv.DIV, dict(y=FP32, out=FP32), False),
            (fv.SQRT, dict(out=FP32), True),
            (fv.SGD, dict(y=FP32, u=FP32, z=FP32, z2=FP32), True),
            (fv.ADAMW, dict(y=BF16, u=FP32, v=FP32, z=FP32, z2=FP32, z3=FP32), True),
            (fv.SUB, dict(y=FP32, out=INT8), False),
            (fv.COPY, dict(out=BF16), False),
        ]
        commands = []
        previous = None
        for op, formats, in_place in steps:
            inputs = {}
            if previous is not None:
                if op == fv.DEQUANT:
                    inputs = dict(x=previous["z"], y=previous["z2"])
                else:
                    inputs = dict(x=previous["z"])
            words, previous = b2b_command(s, arena, op, rows, cols, formats, in_place, inputs)
            commands.append(words)
        chains.append(commands)
    start(s)
    s.mark("operands")
    s.run([arena.load(lay), b2b_params(rng)])
    for number, commands in enumerate(chains):
        s.mark("dependent chain %d" % number)
        s.run(commands)
    s.mark("the chains interleaved")
    s.run([words for step in zip(*chains) for words in step])
    s.run([arena.store(lay)])
    return finish_nan(s)


# NaN and abort with two commands in the vector unit


def nan_pair_tensors(s, arena, rows, cols, nan_row):
    """Inputs of an ADD whose result holds a NaN in one row, or none for nan_row None."""
    rng = s.rng
    x = random_values(rng, FP32, (rows, cols), 1.0, 0.0)
    if nan_row is not None:
        x[nan_row, cols // 2] = 0x7FC00000
    y = random_values(rng, FP32, (rows, cols), 1.0, 0.0)
    tensors = dict(x=arena.tensor(rows, cols, FP32, values=x),
                   y=arena.tensor(rows, cols, FP32, values=y, extra=1))
    tensors["z"] = arena.tensor(rows, cols, BF16, extra=2)
    return vec(fv.ADD, rows, cols, **tensors)


@case
def vector_nan_pair(seed):
    """NAN_INDEX with two commands in the vector unit: a NaN of the newer one, of both,
    and of the older one, each after a reset."""
    s = b2b_session("vector_nan_pair", seed)
    s.vpu_watch = {"aborts": 0}
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x2000, 0x6000)
    # (title, older command's NaN row, newer command's NaN row, which one NAN_INDEX names)
    scenarios = (
        ("the newer command stores a NaN", None, 0, 1),
        ("both store a NaN, the older one in its last row", 23, 1, 0),
        ("the older command stores a NaN in its first row", 0, None, 0),
        ("a NaN in the newer command's last row", None, 2, 1),
    )
    pairs = []
    for _, older_row, newer_row, _ in scenarios:
        older = nan_pair_tensors(s, arena, 24, 256, older_row)
        newer = nan_pair_tensors(s, arena, 3, 20, newer_row)
        pairs.append((older, newer))
    quiet = nan_pair_tensors(s, arena, 2, 8, None)
    start(s, fm.IRQ_BARRIER | fm.IRQ_NAN)
    s.mark("operands")
    s.run([arena.load(lay)])
    for number, ((title, _, _, named), (older, newer)) in enumerate(zip(scenarios, pairs)):
        if number:
            s.reset()
            start(s, fm.IRQ_BARRIER | fm.IRQ_NAN, tail=s.head)
        s.mark("NaN with two commands in the unit: " + title)
        s.push([quiet, older, newer])
        wanted = s.head - 2 + named
        s.push([fm.barrier(irq=False)])
        budget = s.kick()
        assert s.model.reg["NAN_INDEX"] == wanted, title
        s.poll("BARRIER_INDEX", 0xFFFFFFFF, s.head - 1, budget)
        s.read("NAN_INDEX", wanted)
        s.read("STATUS", fm.STATUS_NAN_SEEN, fm.STATUS_NAN_SEEN)
        s.read("IRQ_STATUS", fm.IRQ_NAN, fm.IRQ_NAN)
        s.write("IRQ_STATUS", fm.IRQ_NAN)
        s.model.reg["IRQ_STATUS"] &= ~fm.IRQ_NAN
    s.run([arena.store(lay)])
    return finish_nan(s)


# Cycles from the NaN report of the first command to the abort, time for the first
# stores of the command behind it
ABORT_PAIR_DELAY = 120


@case
def vector_abort_pair(seed):
    """Abort with two long VECTOR commands in the vector unit and a store in flight,
    started a fixed time after an earlier VECTOR's NaN report is seen."""
    s = b2b_session("vector_abort_pair", seed)
    s.vpu_watch = {"abort_held": 1, "abort_pair": 1, "abort_stores": 1, "aborts": 1}
    lay = fp.Layout(s, 0x0100_0000)
    rng = s.rng
    arena = Arena(s, 0x1000, 0xE000)

    # A short ADD that stores one NaN, and a store of the area around its output that
    # waits for it
    nan_x = random_values(rng, FP32, (2, 40), special=0.0)
    nan_x[1, 7] = 0x7FC00000
    first_x = arena.tensor(2, 40, FP32, values=nan_x)
    first_y = arena.tensor(2, 40, BF16, values=random_values(rng, BF16, (2, 40), special=0.0))
    area = arena.tensor(16, 256, FP32, values=random_values(rng, FP32, (16, 256)))
    first_z = Tensor(area.base + 40, 20, 2, 40, FP32)
    first = vec(fv.ADD, 2, 40, x=first_x, y=first_y, z=first_z)
    store_dram = (lay.take_dram(16 * 2048 + 4096) + 4095) & ~4095
    prefill(s, store_dram, 16 * 2048)
    store = fm.dma_store(store_dram, area.base, 1024, counts=(16, 1, 1),
                         umem_strides=(64, 0, 0), dram_strides=(2048, 0, 0))

    # Two long commands behind it, a VECTOR that reads the first one's output and a
    # load into the second one's input, which both wait and never start
    long_words, long_input = long_vector(s, arena)
    second_x = arena.tensor(32, 512, FP32, values=random_values(rng, FP32, (32, 512)))
    second_y = arena.tensor(32, 512, BF16, values=random_values(rng, BF16, (32, 512)))
    second_z = arena.tensor(32, 512, FP32, extra=1)
    second = vec(fv.SUB, 32, 512, x=second_x, y=second_y, z=second_z)
    reader = vec(fv.COPY, 4, 40, x=Tensor(second_z.base, second_z.pitch, 4, 40, FP32),
                 z=arena.tensor(4, 40, BF16))
    overwrite_source = lay.take_dram(LONG_ROWS * LONG_COLS)
    s.place(overwrite_source, s.random_bytes(LONG_ROWS * LONG_COLS))
    overwrite = fm.dma_load(overwrite_source, long_input.base, LONG_ROWS * LONG_COLS)
    after = vec(fv.MUL, 2, 40, x=first_x, y=first_y, z=arena.tensor(2, 40, FP32))

    start(s, fm.IRQ_BARRIER | fm.IRQ_ABORT_DONE)
    s.read("NAN_INDEX", 0)
    s.mark("operands")
    s.run([arena.load(lay)])

    # The first ADD retires before the store issues, so the model runs it, and the
    # store leaves every granule old or new
    batch = [first, store, long_words, second, reader, overwrite]
    indices = s.kick_unfinished(batch)
    s.model.execute(indices[0], first)
    scratch = copy.deepcopy(s.model)
    scratch.execute(indices[1], store)
    s.forget_writes(store)
    for granule in range(store_dram // 16, (store_dram + 16 * 2048) // 16):
        old, _ = s.model.dram.read(granule * 16, 16)
        new, _ = scratch.dram.read(granule * 16, 16)
        s.either_word(granule * 16, old, new)
    cuts = [outcomes(s, long_words), outcomes(s, second)]
    for words in (long_words, second):
        s.forget_writes(words)
    # The NaN report comes when the ADD retires, and the long commands start behind the
    # store that waited for it. Their first stores follow within about 30 cycles.
    s.mark("abort with two long VECTOR commands in the unit")
    s.poll("STATUS", fm.STATUS_NAN_SEEN, fm.STATUS_NAN_SEEN, 6000)
    s.idle(ABORT_PAIR_DELAY)
    s.abort_when(writes=1, timeout=100)
    recover_from_abort(s, 2000, nan=True)

    s.mark("run after abort")
    arena_store = arena.store(lay)
    s.run([after, arena_store])
    for cut in cuts:
        either_in_store(s, arena, cut)
    return finish_nan(s)


# Batches that the vector unit starts out of queue order


WALK_BATCH, WALK_ROWS, WALK_COLS = 8, 4, 32
# Last stage of each program at 32 lanes. Of the operations used here both keep a lane
# unit busy every cycle, so the walker gathers the commands of each.
WALK_LENGTH = {fv.QUANT: 42, fv.ADAMW: 105}
WALK_LANES = 32
# A NaN sits in the last column of the row that equals the command's batch position
# modulo its rows, so that the commands of one batch store theirs at different times


def walk_session(name, seed):
    """A session with the vector-unit monitor and the short memory latency of the
    alternating batches, so that every command of a batch is in the unit before the
    walker picks the third one."""
    s = b2b_session(name, seed, latency=ALT_LATENCY, backpressure=0)
    s.meta["ooo"] = 0
    s.vpu_watch = {"lanes": WALK_LANES, "aborts": 0}
    return s


def walk_order(ops, lengths=WALK_LENGTH):
    """Start position of each command by the walk rule, when all of them are in the
    unit. The first command starts first. After that the walker takes the oldest waiting
    command of the operation it started last, if that operation keeps a lane unit busy
    and no older waiting command has a longer program, and else the oldest waiting one,
    whether or not that is the oldest in the unit. lengths holds the program lengths of
    the operations that keep a unit busy, and only these gather."""
    waiting = list(range(len(ops)))
    order = []
    while waiting:
        pick = waiting[0]
        if order and ops[order[-1]] in lengths:
            same = [c for c in waiting if ops[c] == ops[order[-1]]]
            length = lengths[ops[order[-1]]]
            if same and all(lengths.get(ops[o], 0) <= length for o in waiting if o < same[0]):
                pick = same[0]
        order.append(pick)
        waiting.remove(pick)
    return [order.index(c) for c in range(len(ops))]


NAN_BITS = {BF16: 0x7FC0, FP32: 0x7FC00000}


def walk_command(s, arena, op, rows=WALK_ROWS, cols=WALK_COLS, nan_row=None, formats=None,
                 **shared):
    """A QUANT or an ADAMW on new tensors, with no NaN unless nan_row is given. QUANT
    takes BF16 and ADAMW FP32 unless formats says otherwise. shared names tensors that
    the command takes from other commands."""
    rng = s.rng
    formats = formats or {}
    tensors = dict(shared)
    if op == fv.QUANT:
        if "x" not in tensors:
            fmt = formats.get("x", BF16)
            x = random_values(rng, fmt, (rows, cols), 1.5, 0.0)
            if nan_row is not None:
                x[nan_row, cols - 1] = NAN_BITS[fmt]
            tensors["x"] = arena.tensor(rows, cols, fmt, values=x)
        if "z" not in tensors:
            tensors["z"] = arena.tensor(rows, cols, INT8, extra=1)
        if "z2" not in tensors:
            tensors["z2"] = arena.tensor(rows, cols, FP32, elements=fv.ceil_div(cols, 32),
                                         extra=1)
        return vec(fv.QUANT, rows, cols, **tensors), tensors
    for number, name in enumerate(("x", "y", "u", "v")):
        if name in tensors:
            continue
        fmt = formats.get(name, FP32)
        values = random_values(rng, fmt, (rows, cols), 0.1 if name == "y" else 1.5, 0.0)
        if name == "v":
            values = positive(values, fmt)
        if name == "y" and nan_row is not None:
            values[nan_row, cols - 1] = NAN_BITS[fmt]
        tensors[name] = arena.tensor(rows, cols, fmt, values=values, extra=number % 2)
    for out in ("z", "z2", "z3"):
        if out not in tensors:
            tensors[out] = arena.tensor(rows, cols, formats.get(out, FP32), extra=1)
    return vec(fv.ADAMW, rows, cols, B2B_ADAMW_P, **tensors), tensors


def walk_batch(s, arena, nan=(), shapes=None, formats=None, links=None):
    """Eight commands, QUANT and ADAMW in turn, QUANT first. nan lists the positions that
    store a NaN, shapes and formats map a position to its rows and columns and to its
    operand formats, and links maps a position to a function of the earlier commands'
    tensors that gives the tensors it shares with them. Returns the command words and
    the tensors of each."""
    commands, tensors = [], []
    for position in range(WALK_BATCH):
        op = fv.ADAMW if position % 2 else fv.QUANT
        rows, cols = (shapes or {}).get(position, (WALK_ROWS, WALK_COLS))
        shared = links[position](tensors) if links and position in links else {}
        words, used = walk_command(s, arena, op, rows, cols,
                                   nan_row=position % rows if position in nan else None,
                                   formats=(formats or {}).get(position), **shared)
        commands.append(words)
        tensors.append(used)
    return commands, tensors


def walk_ops(commands):
    return [fm.field(words[0], 7, 4) for words in commands]


def watch_walk(s, commands, first_rank=0, ranked=None, operands=None, after=None,
               lengths=WALK_LENGTH):
    """Let the monitor note the start of every command. The first ranked ones (all by
    default) must start at the positions of the walk rule, counted on from first_rank.
    operands and after map a batch position to the inputs that tell the command apart
    and to the count of commands that must be done before it starts."""
    ranked = len(commands) if ranked is None else ranked
    ranks = walk_order(walk_ops(commands[:ranked]), lengths)
    for position, words in enumerate(commands):
        s.watch_vector(words, (operands or {}).get(position),
                       rank=first_rank + ranks[position] if position < ranked else None,
                       after=(after or {}).get(position))


def check_walk_nan(s, commands, nan):
    """The model's NaN flags of the batch just run, as the case means them."""
    log = s.model.vector_log[-len(commands):]
    flags = tuple(position for position, entry in enumerate(log) if entry["nan"])
    if flags != tuple(nan):
        raise fm.CaseError("batch stores NaN at %s, meant %s" % (flags, tuple(nan)))


# (title, batch positions that store a NaN). The walk starts the batch as Q0 A1 A3 A5 A7
# Q2 Q4 Q6, and NAN_INDEX names the first of them in queue order.
WALK_NAN_SCENARIOS = (
    ("QUANT 2 started after ADAMW 3 and 5", (2, 3, 5)),
    ("QUANT 4 started after ADAMW 5 and 7", (4, 5, 7)),
    ("QUANT 6 started after ADAMW 7", (6, 7)),
    ("ADAMW 7 alone, started ahead of three older QUANT", (7,)),
    ("ADAMW 3, started early, and QUANT 6", (3, 6)),
)


@case
def vector_walk_nan(seed):
    """NAN_INDEX, NAN_SEEN and the NaN interrupt for alternating QUANT and ADAMW batches
    of 4 x 32 that the unit starts out of queue order, with NaNs in commands started
    late and early, each after a reset."""
    s = walk_session("vector_walk_nan", seed)
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x1000, 0x6000)
    batches = [walk_batch(s, arena, nan)[0] for _, nan in WALK_NAN_SCENARIOS]
    params = b2b_params(s.rng)
    start(s)
    s.mark("operands")
    s.run([arena.load(lay)])

    for (title, nan), commands in zip(WALK_NAN_SCENARIOS, batches):
        s.reset()
        start(s, fm.IRQ_NAN, tail=s.head)
        s.mark("NaN in a batch started out of order: " + title)
        indices = s.push([params] + commands + [fm.barrier(irq=False)])
        watch_walk(s, commands)
        budget = s.kick()
        check_walk_nan(s, commands, nan)
        wanted = indices[1 + nan[0]]
        assert s.model.reg["NAN_INDEX"] == wanted, title
        s.wait_irq(budget)
        s.poll("BARRIER_INDEX", 0xFFFFFFFF, indices[-1], budget)
        s.read("NAN_INDEX", wanted)
        s.read("STATUS", fm.STATUS_IDLE | fm.STATUS_NAN_SEEN, 0x1F)
        s.read("IRQ_STATUS", fm.IRQ_NAN, 0xF)
        s.write("IRQ_STATUS", fm.IRQ_NAN)
        s.model.reg["IRQ_STATUS"] &= ~fm.IRQ_NAN
        s.read("IRQ_STATUS", 0, 0xF)

    s.run([arena.store(lay)], irq=False)
    return finish_nan(s)


# Shapes of 4 beats or fewer for the ADAMW commands, so that the first one still drains
# while the other three walk, and QUANT rows of one to seven groups with short last
# groups. ADAMW 1 and 5 mix BF16 and FP32 operands.
WALK_SHAPES = {0: (3, 40), 1: (2, 64), 2: (2, 100), 3: (1, 100), 4: (1, 200), 5: (4, 17),
               6: (4, 17), 7: (2, 50)}
WALK_MIXED = dict(x=BF16, y=FP32, u=FP32, v=BF16, z=BF16, z2=FP32, z3=BF16)
WALK_FORMATS = {0: dict(x=FP32), 1: WALK_MIXED, 4: dict(x=FP32), 5: WALK_MIXED}
# (title, shapes, NaN positions)
WALK_SHAPE_BATCHES = (
    ("odd shapes and mixed formats", WALK_SHAPES, ()),
    ("odd shapes with NaNs in the short last group of QUANT 2 and in ADAMW 5", WALK_SHAPES,
     (2, 5)),
    ("one beat each with NaNs in QUANT 4, ADAMW 5 and ADAMW 7",
     {position: (1, WALK_COLS) for position in range(WALK_BATCH)}, (4, 5, 7)),
)


@case
def vector_walk_shapes(seed):
    """Alternating batches that the unit starts out of queue order with other shapes:
    QUANT rows of several groups with short last groups, ADAMW in mixed formats, and
    commands of one beat each, which all drain together."""
    s = walk_session("vector_walk_shapes", seed)
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x1000, 0x6000)
    batches = [walk_batch(s, arena, nan, shapes, WALK_FORMATS)[0]
               for _, shapes, nan in WALK_SHAPE_BATCHES]
    params = b2b_params(s.rng)
    start(s)
    s.mark("operands")
    s.run([arena.load(lay)])

    for (title, _, nan), commands in zip(WALK_SHAPE_BATCHES, batches):
        s.reset()
        start(s, tail=s.head)
        s.mark("batch started out of order: " + title)
        watch_walk(s, commands)
        barrier = s.run([params] + commands)
        check_walk_nan(s, commands, nan)
        s.read("NAN_INDEX", barrier - WALK_BATCH + nan[0] if nan else 0)
        s.read("STATUS", fm.STATUS_IDLE | (fm.STATUS_NAN_SEEN if nan else 0), 0x1F)
        s.read("IRQ_STATUS", fm.IRQ_NAN if nan else 0, 0xF)

    s.run([arena.store(lay)])
    return finish_nan(s)


@case
def vector_walk_depend(seed):
    """Alternating batches of 4 x 32 in which one command conflicts with an older one
    that the walk would start around it: a QUANT of an ADAMW's new weights, an ADAMW
    that updates in place the weights an older QUANT reads, and an ADAMW on an older
    ADAMW's outputs beside a QUANT whose scales overwrite an older ADAMW's moments.
    Then DMA commands behind a batch that must wait for the QUANT commands that the walk
    starts last."""
    s = walk_session("vector_walk_depend", seed)
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x1000, 0x6000)
    # (title, links, inputs that tell a command apart, commands done before it starts)
    layouts = (
        ("QUANT 4 reads the weights ADAMW 1 writes",
         {4: lambda t: dict(x=t[1]["z"])}, {}, {4: 2}),
        ("ADAMW 5 updates in place the weights QUANT 2 reads",
         {5: lambda t: dict(x=t[2]["x"], z=t[2]["x"])}, {5: ("y", "u", "v")}, {5: 3}),
        ("ADAMW 5 steps on the outputs of ADAMW 1, QUANT 6 writes its scales over the "
         "second moment of ADAMW 3",
         {5: lambda t: dict(x=t[1]["z"], u=t[1]["z2"], v=t[1]["z3"], z=t[1]["z"],
                            z2=t[1]["z2"], z3=t[1]["z3"]),
          6: lambda t: dict(z2=Tensor(t[3]["z3"].base, t[3]["z3"].pitch, WALK_ROWS, 1, FP32))},
         {}, {5: 2, 6: 4}),
    )
    batches = [walk_batch(s, arena, links=links)[0] for _, links, _, _ in layouts]
    # DMA commands behind a batch that wait for its late starters: stores of the codes and
    # scales of QUANT 2 and a load over the input of QUANT 6, the last one to start
    late, late_tensors = walk_batch(s, arena)
    stores = []
    for tensor in (late_tensors[2]["z"], late_tensors[2]["z2"]):
        length = (tensor.last() - tensor.base + 1) * 16
        dram = lay.take_dram(length + 128) + 64
        prefill(s, dram, length)
        stores.append(fm.dma_store(dram, tensor.base, length))
    overwritten = late_tensors[6]["x"]
    length = (overwritten.last() - overwritten.base + 1) * 16
    source = lay.take_dram(length)
    s.place(source, s.random_bytes(length))
    overwrite = fm.dma_load(source, overwritten.base, length)
    start(s)
    s.mark("operands")
    s.run([arena.load(lay), b2b_params(s.rng)])

    for number, ((title, _, operands, after), commands) in enumerate(zip(layouts, batches)):
        # The commands ahead of the first waiting one are in the unit together
        ranked = min(after)
        base = number * WALK_BATCH
        watch_walk(s, commands, first_rank=base, ranked=ranked, operands=operands,
                   after={position: base + count for position, count in after.items()})
        s.mark("dependency in a batch started out of order: " + title)
        s.run(commands)
        check_walk_nan(s, commands, ())

    s.mark("stores of QUANT 2 and a load over the input of QUANT 6 behind a batch")
    watch_walk(s, late, first_rank=len(layouts) * WALK_BATCH)
    s.run(late + stores + [overwrite])
    s.run([arena.store(lay)])
    return finish_nan(s)


# Cycles from the NaN report of the first QUANT to the abort. The first ADAMW walks its
# 64 beats in about 400 cycles, the short ADAMW 3 follows, and ADAMW 5 walks 400 cycles
# more, so the abort comes while ADAMW 5 walks, with ADAMW 3 and 5 started ahead of
# QUANT 2 and ADAMW 3 written in full but waiting to retire behind QUANT 2.
WALK_ABORT_DELAY = 550
WALK_ABORT_LONG = (32, 64)


@case
def vector_walk_abort(seed):
    """Abort in an alternating batch once two commands have started ahead of an older
    one: ADAMW 1 and 5 of 32 x 64, the others of 4 x 32, then a batch run afresh."""
    s = walk_session("vector_walk_abort", seed)
    s.vpu_watch.update({"aborts": 1, "abort_held": 4, "abort_passed": (2, 0, WALK_BATCH - 1)})
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x1000, 0xE000)
    # QUANT 0 stores the NaN that times the abort. The dropped commands that store one
    # must not report it.
    cut_nan = (0, 2, 3, 5)
    batch, _ = walk_batch(s, arena, cut_nan, shapes={1: WALK_ABORT_LONG, 5: WALK_ABORT_LONG})
    again, _ = walk_batch(s, arena, (4,))
    params = b2b_params(s.rng)
    start(s, fm.IRQ_BARRIER | fm.IRQ_ABORT_DONE)
    s.mark("operands")
    s.run([arena.load(lay), params])
    s.read("NAN_INDEX", 0)

    s.mark("abort in a batch started out of order")
    indices = s.kick_unfinished(batch + [fm.barrier(irq=True)])
    watch_walk(s, batch, ranked=0)
    s.model.execute(indices[0], batch[0])
    cuts = [outcomes(s, words) for words in batch[1:]]
    for words in batch[1:]:
        s.forget_writes(words)
    s.poll("STATUS", fm.STATUS_NAN_SEEN, fm.STATUS_NAN_SEEN, 3000)
    s.read("NAN_INDEX", indices[0])
    s.write("IRQ_STATUS", fm.IRQ_NAN)
    s.model.reg["IRQ_STATUS"] &= ~fm.IRQ_NAN
    s.idle(WALK_ABORT_DELAY)
    s.abort_when(timeout=100)
    recover_from_abort(s, 2000, nan=True, nan_irq=False)

    s.mark("batch after the abort")
    watch_walk(s, again)
    arena_store = arena.store(lay)
    s.run([params] + again + [arena_store])
    check_walk_nan(s, again, (4,))
    for cut in cuts:
        either_in_store(s, arena, cut)
    return finish_nan(s)


@case
def vector_walk_barrier(seed):
    """BARRIER behind alternating batches that the unit starts out of queue order: a
    batch and its barrier's interrupt, a barrier in the middle of a batch, and a batch
    whose QUANT 2 and ADAMW 3 store NaNs. At every interrupt the block must be idle."""
    s = walk_session("vector_walk_barrier", seed)
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x1000, 0x6000)
    plain, _ = walk_batch(s, arena)
    split, _ = walk_batch(s, arena)
    with_nan, _ = walk_batch(s, arena, (2, 3))
    half = WALK_BATCH // 2
    parts = (
        ("a batch and a barrier", [plain], ()),
        ("a barrier in the middle of a batch", [split[:half], split[half:]], ()),
        ("a batch with NaNs in QUANT 2 and ADAMW 3", [with_nan], (2, 3)),
    )
    start(s)
    s.mark("operands")
    s.run([arena.load(lay), b2b_params(s.rng)])

    first_rank = 0
    for title, pieces, nan in parts:
        commands = []
        for number, piece in enumerate(pieces):
            watch_walk(s, piece, first_rank=first_rank)
            first_rank += len(piece)
            commands += piece + [fm.barrier(irq=number == len(pieces) - 1)]
        s.mark("barrier behind a batch started out of order: " + title)
        s.push(commands)
        budget = s.kick()
        check_walk_nan(s, [w for piece in pieces for w in piece], nan)
        s.wait_irq(budget)
        status = fm.STATUS_IDLE | (fm.STATUS_NAN_SEEN if nan else 0)
        s.read("STATUS", status, 0x1F)
        s.read("IRQ_STATUS", s.model.reg["IRQ_STATUS"], 0xF)
        for name in ("BARRIER_INDEX", "BARRIER_COUNT", "NAN_INDEX", "ERR_CODE"):
            s.read(name)
        s.write("IRQ_STATUS", s.model.reg["IRQ_STATUS"])
        s.model.reg["IRQ_STATUS"] = 0
        s.read("IRQ_STATUS", 0, 0xF)

    s.run([arena.store(lay)])
    return finish_nan(s)


# Program lengths at 8 lanes, where every operation gathers its commands
NARROW_LANES = 8
NARROW_LENGTH = {fv.MIN: 7, fv.MAX: 7, fv.SGD: 33, fv.DIV: 36, fv.SQRT: 36, fv.QUANT: 49,
                 fv.ADAMW: 127}
NARROW_LENGTH.update({op: 13 for op in (fv.COPY, fv.ADD, fv.SUB, fv.MUL, fv.FMA, fv.SCALE,
                                         fv.AXPY, fv.DEQUANT)})


# The first command of a batch walks 8 beats, so that the commands behind it, which
# arrive one every 3 cycles, are all in the unit when the walker picks the second one
NARROW_FIRST = (1, 256)


def narrow_command(s, arena, op, cols, nan):
    """An ADD or a SQRT of one row in FP32, SQRT on positive inputs."""
    x = random_values(s.rng, FP32, (1, cols), 1.5, 0.0)
    if op == fv.SQRT:
        x = positive(x, FP32)
    if nan:
        x[0, cols - 1] = NAN_BITS[FP32]
    tensors = dict(x=arena.tensor(1, cols, FP32, values=x))
    if op == fv.ADD:
        tensors["y"] = arena.tensor(1, cols, FP32, extra=1,
                                    values=random_values(s.rng, FP32, (1, cols), 1.5, 0.0))
    tensors["z"] = arena.tensor(1, cols, FP32, extra=1)
    return vec(op, 1, cols, **tensors)


def narrow_batch(s, arena, first, second, nan):
    return [narrow_command(s, arena, first if position % 2 == 0 else second,
                           NARROW_FIRST[1] if position == 0 else WALK_COLS, position in nan)
            for position in range(WALK_BATCH)]


@case
def vector_walk_narrow(seed):
    """Batches of 1 x 32 behind a first command of 1 x 256 that the unit starts out of
    queue order at 8 lanes, where every operation gathers: QUANT and ADAMW, SQRT and
    ADD (SQRT 2, 4 and 6 go ahead of ADD 1), and ADD and SQRT (SQRT 3, 5 and 7 go ahead
    of ADD 2), each after a reset and with NaNs in a command started late and in a
    younger one started early."""
    if fm.BUILD_ENGINES == fm.NUM_ENGINES:
        raise fm.CaseError("vector_walk_narrow is written for the laid-out build")
    s = walk_session("vector_walk_narrow", seed)
    s.vpu_watch["lanes"] = NARROW_LANES
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x0800, 0x1000)
    one_beat = {position: (1, WALK_COLS) for position in range(WALK_BATCH)}
    one_beat[0] = NARROW_FIRST
    batches = (
        ("QUANT and ADAMW, NaNs in QUANT 2 and ADAMW 3",
         walk_batch(s, arena, (2, 3), one_beat)[0], (2, 3)),
        ("SQRT and ADD, NaNs in ADD 1 and SQRT 4",
         narrow_batch(s, arena, fv.SQRT, fv.ADD, (1, 4)), (1, 4)),
        ("ADD and SQRT, NaNs in ADD 2 and SQRT 5",
         narrow_batch(s, arena, fv.ADD, fv.SQRT, (2, 5)), (2, 5)),
    )
    params = b2b_params(s.rng)
    start(s)
    s.mark("operands")
    s.run([arena.load(lay)])

    for title, commands, nan in batches:
        s.reset()
        start(s, tail=s.head)
        s.mark("batch started out of order at 8 lanes: " + title)
        watch_walk(s, commands, lengths=NARROW_LENGTH)
        barrier = s.run([params] + commands)
        check_walk_nan(s, commands, nan)
        s.read("NAN_INDEX", barrier - WALK_BATCH + nan[0])
        s.read("STATUS", fm.STATUS_IDLE | fm.STATUS_NAN_SEEN, 0x1F)
        s.read("IRQ_STATUS", fm.IRQ_NAN, 0xF)

    s.run([arena.store(lay)])
    return finish_nan(s)


# Streams of more than eight commands


# Last stage of each program and whether its operation gathers, at 32 lanes (architecture
# document, "Commands in the unit") and at 8 lanes, where every operation gathers
STREAM_PROGRAMS = {op: (9, False) for op in fv.OPS}
STREAM_PROGRAMS.update({fv.MIN: (3, False), fv.MAX: (3, False), fv.SGD: (23, False),
                        fv.DIV: (32, False), fv.SQRT: (32, False), fv.QUANT: (42, True),
                        fv.ADAMW: (105, True)})
NARROW_PROGRAMS = {op: (length, True) for op, length in NARROW_LENGTH.items()}
# Passes of a beat through the lanes, Lp, at 8 and 16 lanes (interface specification,
# "Throughput")
LANE_PASS_CYCLES = {fv.QUANT: 2, fv.SGD: 3, fv.ADAMW: 7}

# Letters of a stream pattern: operation, rows and columns. A letter followed by "!"
# stores a NaN.
STREAM_SHAPES = {"A": (fv.ADAMW, 4, 32), "a": (fv.ADAMW, 4, 64), "Q": (fv.QUANT, 4, 32),
                 "q": (fv.QUANT, 4, 256), "S": (fv.SQRT, 1, 32), "C": (fv.COPY, 2, 32)}
NARROW_SHAPES = {"a": (fv.ADAMW, 2, 64), "Q": (fv.QUANT, 4, 128), "q": (fv.QUANT, 4, 64),
                 "S": (fv.SQRT, 1, 32), "s": (fv.SQRT, 2, 64), "T": (fv.SQRT, 4, 256),
                 "D": (fv.ADD, 1, 32), "m": (fv.MIN, 1, 32), "C": (fv.COPY, 1, 32)}


def plain_command(s, arena, op, rows, cols, nan=False, **shared):
    """A COPY, ADD, MIN or SQRT in FP32 on new tensors, SQRT on positive inputs, with a
    NaN in the last column of the first row when asked."""
    tensors = dict(shared)
    for name in fv.OPS[op][1]:
        if name in tensors:
            continue
        values = random_values(s.rng, FP32, (rows, cols), 1.5, 0.0)
        if op == fv.SQRT:
            values = positive(values, FP32)
        if nan and name == "x":
            values[0, cols - 1] = NAN_BITS[FP32]
        tensors[name] = arena.tensor(rows, cols, FP32, values=values, extra=1)
    if "z" not in tensors:
        tensors["z"] = arena.tensor(rows, cols, FP32, extra=1)
    return vec(op, rows, cols, **tensors), tensors


class Stream:
    """Commands of one stream in queue order, with what the monitor needs of each VECTOR:
    the inputs that tell it apart and the VECTOR it must wait for."""

    def __init__(self, s, arena, shapes, programs):
        self.s = s
        self.arena = arena
        self.shapes = shapes
        self.programs = programs
        self.commands = []
        self.vectors = []

    def vector(self, letter, nan=False, operands=None, waits_for=None, shape=None, **shared):
        """Adds one VECTOR and returns its number in the stream. shape replaces the rows
        and columns of the letter, and waits_for names the VECTOR it conflicts with."""
        op, rows, cols = self.shapes[letter]
        rows, cols = shape or (rows, cols)
        if op in (fv.QUANT, fv.ADAMW):
            words, tensors = walk_command(self.s, self.arena, op, rows, cols,
                                          nan_row=0 if nan else None, **shared)
        else:
            words, tensors = plain_command(self.s, self.arena, op, rows, cols, nan, **shared)
        self.commands.append(words)
        self.vectors.append(dict(words=words, tensors=tensors, nan=nan, operands=operands,
                                 waits_for=waits_for))
        return len(self.vectors) - 1

    def pattern(self, text):
        """Adds the VECTOR commands of a pattern and returns their numbers."""
        numbers = []
        for position, letter in enumerate(text):
            if letter == "!" or letter == " ":
                continue
            numbers.append(self.vector(letter, nan=text[position + 1:position + 2] == "!"))
        return numbers

    def add(self, words):
        self.commands.append(words)

    def tensor(self, number, name):
        return self.vectors[number]["tensors"][name]

    def store(self, lay, tensor):
        """DMA_STORE of a tensor's words into prefilled DRAM."""
        length = (tensor.last() - tensor.base + 1) * 16
        dram = lay.take_dram(length + 128) + 64
        prefill(self.s, dram, length)
        self.add(fm.dma_store(dram, tensor.base, length))

    def overwrite(self, lay, tensor):
        """DMA_LOAD of random bytes over a tensor's words."""
        length = (tensor.last() - tensor.base + 1) * 16
        source = lay.take_dram(length)
        self.s.place(source, self.s.random_bytes(length))
        self.add(fm.dma_load(source, tensor.base, length))

    def watch(self, base):
        """Every VECTOR under the walk-rule check, and the ones that wait for an older one
        with the count of commands that must be done before they start. base is the count
        of VECTOR commands taken since the last reset ahead of the stream."""
        for number, entry in enumerate(self.vectors):
            decoded = fv.Vector(entry["words"], self.s.model.resolve)
            after = entry["waits_for"]
            self.s.watch_vector(entry["words"], entry["operands"],
                                after=None if after is None else base + after + 1,
                                walk=self.programs[decoded.op])

    def nan(self):
        return tuple(number for number, entry in enumerate(self.vectors) if entry["nan"])


def designed_passes(ops, programs):
    """Places in a stream where a command that gathers is followed by a command of another
    operation with no longer a program and then by seven of its own operation. Each of
    these must give seven passes and one passed-over command behind eight held ones."""
    count = 0
    for position in range(len(ops) - 8):
        first, second = ops[position], ops[position + 1]
        length, gathers = programs[first]
        if gathers and second != first and programs[second][0] <= length \
                and all(op == first for op in ops[position + 2:position + 9]):
            count += 1
    return count


def stream_bound(s, commands, lanes):
    """The eight-command rule of the interface specification ("Throughput") applied to
    each eight VECTOR commands of a stream: 1.05 times the bound counts, with the waits
    per change of operation below 32 lanes, plus 200 cycles for every eight commands."""
    vectors = [fv.Vector(words, s.model.resolve) for words in commands
               if words[0] & 0xF == fm.OP_VECTOR]
    counts = 0
    for number, v in enumerate(vectors):
        counts += v.accesses()
        if lanes < 32:
            beats = v.rows * fv.ceil_div(v.cols, fv.BEAT_COLUMNS)
            counts += max(0, beats * (32 // lanes) * LANE_PASS_CYCLES.get(v.op, 1) - v.accesses())
            if number and v.op != vectors[number - 1].op:
                counts += NARROW_LENGTH[vectors[number - 1].op]
    return 1.05 * counts + 200 * fv.ceil_div(len(vectors), WALK_BATCH)


# Each stream must reach its barrier within twice its figure of the eight-command rule,
# plus the usual allowance for its DMA commands and 1,000 cycles for the fetch and the
# barrier. No rule covers a stream of more than eight commands, so the figure is only a
# bound that ends a hung stream well ahead of the watchdog.
STREAM_MARGIN, STREAM_FIXED = 2, 1000


def stream_budget(s, commands, lanes):
    """The stream's figure of the rule and the cycles it may take."""
    allowance = 0
    for words in commands:
        if words[0] & 0xF in (fm.OP_DMA_LOAD, fm.OP_DMA_STORE):
            d = fm.Dma(words)
            rows = d.counts[0] * d.counts[1] * d.counts[2]
            allowance += 600 + rows * (4 + fv.ceil_div(d.row_bytes, 32) * 2)
    rule = stream_bound(s, commands, lanes)
    return rule, int(STREAM_MARGIN * rule) + allowance + STREAM_FIXED


def stream_window(s, label, stream, base=0, lanes=WALK_LANES, nan_index=None):
    """Runs a stream and its barrier in one window, with CYCLES cleared at its start and
    printed at the barrier's interrupt, and checks the registers that the barrier leaves.
    base is the count of VECTOR commands taken since the last reset, and nan_index the
    VECTOR of the stream that NAN_INDEX must name."""
    from perf_cases import CTRL_COUNTER_CLEAR, CTRL_ENABLE
    stream.watch(base)
    designed = designed_passes([fm.field(entry["words"][0], 7, 4) for entry in stream.vectors],
                               stream.programs)
    s.vpu_watch["walk_passes"] += 7 * designed
    s.vpu_watch["walk_full"] += designed
    rule, budget = stream_budget(s, stream.commands, lanes)
    s.figure(label + "_vectors", len(stream.vectors))
    s.figure(label + "_rule", "%.1f" % rule)
    s.figure(label + "_budget", budget)
    indices = s.push(stream.commands + [fm.barrier(irq=True)])
    s.write("CTRL", CTRL_ENABLE | CTRL_COUNTER_CLEAR)
    s.model.reg["RING_HEAD"] = s.head
    s.write("RING_HEAD", s.head)
    s.model.run_ring()
    s.pending = []
    s.cycles += budget
    log = s.model.vector_log[-len(stream.vectors):]
    flags = tuple(number for number, entry in enumerate(log) if entry["nan"])
    if flags != stream.nan():
        raise fm.CaseError("%s stores NaN at %s, meant %s" % (label, flags, stream.nan()))
    if nan_index is not None:
        vector_indices = [index for index, words in zip(indices, stream.commands)
                          if words[0] & 0xF == fm.OP_VECTOR]
        if s.model.reg["NAN_INDEX"] != vector_indices[nan_index]:
            raise fm.CaseError("%s: NAN_INDEX is not that of VECTOR %d" % (label, nan_index))
    s.wait_irq(budget)
    s.print_counter("CYCLES", label + "_cycles")
    nan = fm.STATUS_NAN_SEEN if s.model.nan_seen else 0
    s.read("STATUS", fm.STATUS_IDLE | nan, 0x1F)
    s.read("IRQ_STATUS", s.model.reg["IRQ_STATUS"], 0xF)
    for name in ("BARRIER_INDEX", "BARRIER_COUNT", "NAN_INDEX", "ERR_CODE", "RING_TAIL"):
        s.read(name)
    s.write("IRQ_STATUS", s.model.reg["IRQ_STATUS"])
    s.model.reg["IRQ_STATUS"] = 0
    s.read("IRQ_STATUS", 0, 0xF)
    return indices


def stream_session(name, seed, lanes=WALK_LANES):
    """A session whose monitor counts the passes and the passed-over commands behind
    eight held ones that each stream is built to give."""
    s = walk_session(name, seed)
    s.vpu_watch.update({"lanes": lanes, "walk_passes": 0, "walk_full": 0})
    return s


# Streams of independent commands. In "Xy" followed by seven commands of X's operation,
# the walker, having started X, passes over y for all seven, and the contexts fill behind
# y once the command ahead of it reports (designed_passes). The large ADAMW and QUANT
# commands walk long enough for that report to come first. A stream starts with a command
# that walks long enough for the next few to arrive, because the walker never waits.
STREAM_INDEPENDENT = (
    ("adamw_runs", "ASaaaaaaa ACaaaaaaa AQaaaaaaa SaSaCaaaaaa AS"),
    ("quant_runs", "qSqqqqqqq QAqqqAqqq AqAqAqAq QCqqqqqqq SQ"),
)
STREAM_RANDOM_LENGTH = 32


@case
def vector_stream_walk(seed):
    """Streams of 32 to 40 independent VECTOR commands at 32 lanes, in which the unit
    passes over a short SQRT, COPY or QUANT for runs of ADAMW, over SQRT and COPY for runs
    of QUANT, and over QUANT for an ADAMW among them, and a random stream of the same
    operations, each in one window closed by a barrier."""
    s = stream_session("vector_stream_walk", seed)
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x1000, 0xE000)
    streams = []
    for label, text in STREAM_INDEPENDENT:
        stream = Stream(s, arena, STREAM_SHAPES, STREAM_PROGRAMS)
        stream.pattern(text)
        streams.append((label, stream))
    stream = Stream(s, arena, STREAM_SHAPES, STREAM_PROGRAMS)
    stream.pattern("".join(s.rng.choice(list("AaQqSC"), STREAM_RANDOM_LENGTH,
                                        p=(0.25, 0.15, 0.25, 0.1, 0.15, 0.1))))
    streams.append(("random", stream))
    start(s)
    s.mark("operands")
    s.run([arena.load(lay), b2b_params(s.rng)])

    base = 0
    for label, stream in streams:
        s.mark("stream %s of %d VECTOR commands" % (label, len(stream.vectors)))
        stream_window(s, label, stream, base)
        base += len(stream.vectors)

    s.run([arena.store(lay)])
    return finish_nan(s)


@case
def vector_stream_depend(seed):
    """Streams of 36 and 25 VECTOR commands at 32 lanes with DMA commands among them, in
    which commands wait for a passed-over one or for newer ones started ahead of it: a
    load over the input of a passed-over SQRT, stores of its output and of an output of
    an ADAMW started ahead of it, a SQRT of its output, a QUANT of the new weights of an
    ADAMW started ahead of it, an ADAMW in place of the weights a passed-over QUANT reads,
    a store of untouched words behind eight held commands, a QUANT of a passed-over
    COPY's output, an ADAMW on the outputs of one started ahead of that COPY, and stores,
    a load and a COPY behind a SQRT passed over for QUANT commands."""
    s = stream_session("vector_stream_depend", seed)
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x1000, 0xE000)
    untouched = arena.tensor(4, 32, FP32, values=random_values(s.rng, FP32, (4, 32)))

    adamw = Stream(s, arena, STREAM_SHAPES, STREAM_PROGRAMS)
    sqrt = adamw.pattern("AS")[1]
    runs = adamw.pattern("aaaaaaa")
    adamw.overwrite(lay, adamw.tensor(sqrt, "x"))
    adamw.store(lay, adamw.tensor(sqrt, "z"))
    adamw.store(lay, adamw.tensor(runs[2], "z2"))
    adamw.vector("S", x=adamw.tensor(sqrt, "z"), waits_for=sqrt)
    adamw.vector("Q", shape=(4, 64), x=adamw.tensor(runs[1], "z"), waits_for=runs[1])
    # Commands arrive slowly behind the waiting ones and the DMA commands in the
    # scoreboard, so a run of ADAMW leads up to the next QUANT to be passed over
    quant = adamw.pattern("aaaQ")[3]
    adamw.pattern("aaaaaaa")
    adamw.store(lay, untouched)
    adamw.vector("A", operands=("y", "u", "v"), waits_for=quant,
                 x=adamw.tensor(quant, "x"), z=adamw.tensor(quant, "x"))
    copy = adamw.pattern("aaaC")[3]
    runs = adamw.pattern("aaaaaaa")
    adamw.vector("Q", shape=(2, 32), x=adamw.tensor(copy, "z"), waits_for=copy)
    adamw.store(lay, adamw.tensor(copy, "z"))
    moments = {name: adamw.tensor(runs[3], out) for name, out in
               (("x", "z"), ("u", "z2"), ("v", "z3"))}
    adamw.vector("a", waits_for=runs[3], z=moments["x"], z2=moments["u"], z3=moments["v"],
                 **moments)

    quant_runs = Stream(s, arena, STREAM_SHAPES, STREAM_PROGRAMS)
    sqrt = quant_runs.pattern("qS")[1]
    runs = quant_runs.pattern("qqqqqqq")
    quant_runs.store(lay, quant_runs.tensor(sqrt, "z"))
    quant_runs.store(lay, quant_runs.tensor(runs[3], "z"))
    quant_runs.store(lay, quant_runs.tensor(runs[3], "z2"))
    quant_runs.overwrite(lay, quant_runs.tensor(runs[5], "x"))
    quant_runs.vector("C", shape=(4, 8), x=quant_runs.tensor(runs[4], "z2"), waits_for=runs[4])
    quant_runs.pattern("AqAqAqAqAqAqAqA")

    start(s)
    s.mark("operands")
    s.run([arena.load(lay), b2b_params(s.rng)])
    s.mark("stream of ADAMW runs with waiting commands and DMA")
    stream_window(s, "adamw_depend", adamw)
    s.mark("stream of QUANT runs with waiting commands and DMA")
    stream_window(s, "quant_depend", quant_runs, len(adamw.vectors))
    s.run([arena.store(lay)])
    return finish_nan(s)


# (label, pattern, VECTOR that NAN_INDEX names). Each runs after a reset.
STREAM_NAN = (
    ("nan_passed", "AS!aaa!aaaa QCqqqqqqq SaQaQa", 1),
    ("nan_ahead", "ASaaa!aaaa AQaaaaaaa qSqqqq!qqq AqQa", 4),
    ("nan_quant", "AQ!aa!aaaaa qCqqqqqqq ASaaaaa!aa AqAqS!", 1),
)


@case
def vector_stream_nan(seed):
    """NAN_INDEX, NAN_SEEN and IRQ_STATUS.NAN for streams of 24 to 32 VECTOR commands at
    32 lanes, each after a reset: NaNs in a passed-over SQRT and in an ADAMW started ahead
    of it, a NaN in an ADAMW started ahead of a passed-over SQRT that stores none, and
    NaNs in a passed-over QUANT and in an ADAMW started ahead of it."""
    s = stream_session("vector_stream_nan", seed)
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x1000, 0xE000)
    streams = []
    for label, text, first in STREAM_NAN:
        stream = Stream(s, arena, STREAM_SHAPES, STREAM_PROGRAMS)
        stream.add(b2b_params(s.rng))
        stream.pattern(text)
        streams.append((label, stream, first))
    start(s)
    s.mark("operands")
    s.run([arena.load(lay)])

    for label, stream, first in streams:
        s.reset()
        start(s, tail=s.head)
        s.mark("stream %s, NAN_INDEX names VECTOR %d" % (label, first))
        stream_window(s, label, stream, nan_index=first)

    s.run([arena.store(lay)])
    return finish_nan(s)


@case
def vector_stream_narrow(seed):
    """A stream of 29 VECTOR commands with DMA commands among them on the laid-out build,
    at 8 lanes, where every operation gathers: a SQRT passed over for ADAMW commands, with
    NaNs in it and in one of them, a store and a COPY of its output, an ADD passed over
    for SQRT commands and a MIN for QUANT commands, a load over the MIN's input, and an
    ADD of the new weights of an ADAMW started ahead of the SQRT.

    At 8 lanes the walker runs ahead of the lanes, so it starts each command as it
    arrives unless several arrive while it walks. Each passed-over command therefore
    comes behind a large command of the operation that passes it, whose walk waits for
    input slots while the commands behind it arrive, and the commands that pass it are
    large enough for that first one to report while they are walked."""
    if fm.BUILD_ENGINES == fm.NUM_ENGINES:
        raise fm.CaseError("vector_stream_narrow is written for the laid-out build")
    s = stream_session("vector_stream_narrow", seed, NARROW_LANES)
    lay = fp.Layout(s, 0x0100_0000)
    arena = Arena(s, 0x0800, 0x1700)
    stream = Stream(s, arena, NARROW_SHAPES, NARROW_PROGRAMS)
    sqrt = stream.pattern("aS!")[1]
    runs = stream.pattern("aaa!aaaa")
    stream.store(lay, stream.tensor(sqrt, "z"))
    # The COPY stores the SQRT's NaN again
    stream.vector("C", nan=True, x=stream.tensor(sqrt, "z"), waits_for=sqrt)
    stream.pattern("TDsssssss")
    least = stream.pattern("Qm")[1]
    stream.pattern("qqqqqqq")
    stream.overwrite(lay, stream.tensor(least, "x"))
    weights = stream.tensor(runs[1], "z")
    stream.vector("D", shape=(2, 64), x=weights, waits_for=runs[1])
    start(s)
    s.mark("operands")
    s.run([arena.load(lay), b2b_params(s.rng)])
    s.mark("stream at 8 lanes with waiting commands, DMA and NaNs")
    stream_window(s, "narrow", stream, lanes=NARROW_LANES, nan_index=sqrt)
    s.run([arena.store(lay)])
    return finish_nan(s)
