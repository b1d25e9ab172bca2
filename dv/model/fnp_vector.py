"""VECTOR commands: decode, illegal checks, regions and execution on the unified memory."""

import numpy as np
import softfloatpy as sf

import fnp_model as fm
import fnp_numerics as fn

OPERANDS = ("x", "y", "u", "v", "z", "z2", "z3")
INPUTS = ("x", "y", "u", "v")
GROUP = 32
BEAT_COLUMNS = 32
SCALARS = 15
LAST_WORD = 0xFFFF
ELEMENT_BYTES = {fm.FMT_BF16: 2, fm.FMT_FP32: 4, fm.FMT_INT8: 1}

COPY, ADD, SUB, MUL, FMA, MIN, MAX, SCALE, AXPY, DIV, SQRT, QUANT, DEQUANT, SGD, ADAMW = range(15)

# Inputs, outputs and scalar count of each operation
OPS = {
    COPY: ("COPY", ("x",), ("z",), 0),
    ADD: ("ADD", ("x", "y"), ("z",), 0),
    SUB: ("SUB", ("x", "y"), ("z",), 0),
    MUL: ("MUL", ("x", "y"), ("z",), 0),
    FMA: ("FMA", ("x", "y", "u"), ("z",), 0),
    MIN: ("MIN", ("x", "y"), ("z",), 0),
    MAX: ("MAX", ("x", "y"), ("z",), 0),
    SCALE: ("SCALE", ("x",), ("z",), 1),
    AXPY: ("AXPY", ("x", "y"), ("z",), 1),
    DIV: ("DIV", ("x", "y"), ("z",), 0),
    SQRT: ("SQRT", ("x",), ("z",), 0),
    QUANT: ("QUANT", ("x",), ("z", "z2"), 0),
    DEQUANT: ("DEQUANT", ("x", "y"), ("z",), 0),
    SGD: ("SGD", ("x", "y", "u"), ("z", "z2"), 3),
    ADAMW: ("ADAMW", ("x", "y", "u", "v"), ("z", "z2", "z3"), 7),
}

ANY = (fm.FMT_BF16, fm.FMT_FP32, fm.FMT_INT8)
FLOAT = (fm.FMT_BF16, fm.FMT_FP32)


def allowed(op, name):
    if op == QUANT:
        return {"x": FLOAT, "z": (fm.FMT_INT8,), "z2": (fm.FMT_FP32,)}[name]
    if op == DEQUANT:
        return {"x": (fm.FMT_INT8,), "y": (fm.FMT_FP32,), "z": FLOAT}[name]
    if op in (SGD, ADAMW):
        return FLOAT
    return ANY


def is_scale(op, name):
    return (op, name) in ((QUANT, "z2"), (DEQUANT, "y"))


def ceil_div(x, y):
    return -(-x // y)


def vector(op, rows, cols, p=0, **operands):
    """VECTOR command words. Each operand is (base, pitch, format code)."""
    words = fm.cmd(fm.OP_VECTOR, w0=fm.put(op, 7, 4) | fm.put(p, 11, 8),
                   w1=fm.put(rows, 15, 0) | fm.put(cols, 31, 16))
    for position, name in enumerate(OPERANDS):
        if name in operands:
            base, pitch, fmt = operands[name]
            words[2 + position] = fm.put(base, 15, 0) | fm.put(pitch, 31, 16)
            words[9] |= fm.put(fmt, 3 * position + 2, 3 * position)
    return words


class Operand:
    def __init__(self, name, word, code, fmt, elements):
        self.name = name
        self.base = fm.field(word, 15, 0)
        self.pitch = fm.field(word, 31, 16)
        self.code = code
        self.fmt = fmt
        self.elements = elements
        self.size = ELEMENT_BYTES.get(fmt, 0)
        self.row_words = ceil_div(elements * self.size, 16)

    def last(self, rows):
        return self.base + (rows - 1) * self.pitch + self.row_words - 1

    def row_addresses(self, rows):
        """Word addresses of every row, as a rows x row_words array."""
        starts = self.base + np.arange(rows, dtype=np.int64) * self.pitch
        return starts[:, None] + np.arange(self.row_words, dtype=np.int64)[None, :]

    def same_shape(self, other):
        return (self.base, self.pitch, self.row_words) == (other.base, other.pitch,
                                                           other.row_words)


class Vector:
    """A decoded VECTOR, formats resolved through the precision fields at decode."""

    def __init__(self, words, resolve):
        self.words = list(words)
        self.op = fm.field(words[0], 7, 4)
        self.p = fm.field(words[0], 11, 8)
        self.rows = fm.field(words[1], 15, 0)
        self.cols = fm.field(words[1], 31, 16)
        spec = OPS.get(self.op)
        self.name, used_in, used_out, self.scalar_count = spec if spec else ("ILLEGAL", (), (), 0)
        self.operands = {}
        for position, name in enumerate(OPERANDS):
            if name not in used_in + used_out:
                continue
            code = fm.field(words[9], 3 * position + 2, 3 * position)
            fmt = resolve(code) if code != 3 else 3
            elements = ceil_div(self.cols, GROUP) if is_scale(self.op, name) else self.cols
            self.operands[name] = Operand(name, words[2 + position], code, fmt, elements)
        self.inputs = [self.operands[n] for n in used_in]
        self.outputs = [self.operands[n] for n in used_out]
        self.reads = [self.region(o) for o in self.inputs]
        self.writes = [self.region(o) for o in self.outputs]

    def region(self, operand):
        """The operand's extent as a scoreboard region, in words of the unified memory."""
        if self.rows == 0 or operand.row_words == 0:
            return (fm.SPACE_NONE, 0, 0)
        return (fm.SPACE_UMEM, operand.base, operand.last(self.rows) - operand.base + 1)

    def illegal(self):
        """Error code in the order of the specification, 0 when legal."""
        if self.op not in OPS:
            return fm.ERR_ILLEGAL_FIELD
        for operand in self.operands.values():
            if operand.code == 3 or operand.fmt not in allowed(self.op, operand.name):
                return fm.ERR_ILLEGAL_FORMAT
        if self.rows == 0 or self.cols == 0 or self.p + self.scalar_count > SCALARS:
            return fm.ERR_ILLEGAL_FIELD
        for operand in self.outputs:
            if self.rows > 1 and operand.pitch < operand.row_words:
                return fm.ERR_ILLEGAL_FIELD
        for operand in self.operands.values():
            if operand.last(self.rows) > LAST_WORD:
                return fm.ERR_ILLEGAL_FIELD
        for k, out in enumerate(self.outputs):
            for source in self.inputs:
                if self.extents_meet(out, source) and not out.same_shape(source):
                    return fm.ERR_REGION_OVERLAP
            for other in self.outputs[k + 1:]:
                if self.extents_meet(out, other):
                    return fm.ERR_REGION_OVERLAP
        return 0

    def extents_meet(self, a, b):
        return a.base <= b.last(self.rows) and b.base <= a.last(self.rows)

    def accesses(self):
        """Port-bound count: one access per operand and beat, one per scale word."""
        beats = self.rows * ceil_div(self.cols, BEAT_COLUMNS)
        count = 0
        for operand in self.operands.values():
            if is_scale(self.op, operand.name):
                count += self.rows * operand.row_words
            else:
                count += beats
        return count

    def written_words(self):
        """Every word the outputs write, for a command an abort or reset cuts short."""
        if not self.outputs:
            return np.zeros(0, dtype=np.int64)
        return np.concatenate([o.row_addresses(self.rows).reshape(-1) for o in self.outputs])


# Loads and stores


def load(umem, operand, rows):
    """FP32 bits of an input, rows x elements."""
    addresses = operand.row_addresses(rows)
    data, unknown = umem.words(addresses.reshape(-1))
    width = operand.elements * operand.size
    data = data.reshape(rows, -1)[:, :width].copy()
    if unknown.reshape(rows, -1)[:, :width].any():
        raise fm.CaseError("VECTOR reads undefined data at operand %s" % operand.name.upper())
    if operand.fmt == fm.FMT_FP32:
        return data.view("<u4").astype(np.uint32)
    if operand.fmt == fm.FMT_BF16:
        return data.view("<u2").astype(np.uint32) << np.uint32(16)
    return data.view(np.int8).astype(np.float32).view(np.uint32)


def encode(operand, bits, quant_code=False):
    """Bytes of one output, rows x elements, from FP32 bits."""
    bits = np.asarray(bits, dtype=np.uint32)
    if operand.fmt == fm.FMT_FP32:
        return fn.canonical_bits(bits).astype("<u4").view(np.uint8).reshape(bits.shape[0], -1)
    if operand.fmt == fm.FMT_BF16:
        halves = fn.fp32_to_bf16_bits(bits.view(np.float32))
        return halves.astype("<u2").view(np.uint8).reshape(bits.shape[0], -1)
    codes = fn.f32_to_int8(bits, lowest=-127 if quant_code else -128)
    return codes.view(np.uint8).reshape(bits.shape[0], -1)


def store(umem, operand, rows, data):
    """Whole words from the row start, zero past the last column."""
    padded = np.zeros((rows, operand.row_words * 16), dtype=np.uint8)
    padded[:, :data.shape[1]] = data
    addresses = operand.row_addresses(rows).reshape(-1) % fm.UMEM_WORDS
    umem.data[addresses] = padded.reshape(-1, 16)
    umem.unknown[addresses] = False
    umem.touched[addresses] = True


# Arithmetic on FP32 bit arrays


def add(x, y):
    return fn.sf_apply(sf.f32_add, x, y)


def sub(x, y):
    return fn.sf_apply(sf.f32_sub, x, y)


def mul(x, y):
    return fn.sf_apply(sf.f32_mul, x, y)


def fma(a, b, c):
    """RN(a * b + c), one rounding."""
    return fn.sf_apply(sf.f32_mul_add, a, b, c)


def div(x, y):
    return fn.sf_apply(sf.f32_div, x, y)


def sqrt(x):
    return fn.sf_apply(sf.f32_sqrt, x)


def negate(x):
    return np.asarray(x, dtype=np.uint32) ^ np.uint32(0x80000000)


def minmax(x, y, largest):
    """min or max with NaN when either is NaN and -0 below +0."""
    x = np.asarray(x, dtype=np.uint32)
    y = np.asarray(y, dtype=np.uint32)
    xf, yf = x.view(np.float32), y.view(np.float32)
    nan = np.isnan(xf) | np.isnan(yf)
    first = (xf > yf) if largest else (xf < yf)
    # Equal values differ only for zeros, where the sign bit decides
    equal = (x & y) if largest else (x | y)
    out = np.where(first, x, np.where(xf == yf, equal, y))
    return np.where(nan, fn.F32_NAN, out).astype(np.uint32)


def f32_constant(value):
    return np.array([value], dtype=np.float32).view(np.uint32)[0]


TWO_TO_64 = f32_constant(2.0 ** 64)
ONE_27 = f32_constant(127.0)
TINY = 2.0 ** -120


def quantize(x):
    """INT8 codes (as FP32 bits of the rounded products) and scales of 32-column groups."""
    rows, cols = x.shape
    groups = ceil_div(cols, GROUP)
    codes = np.zeros((rows, cols), dtype=np.uint32)
    scales = np.zeros((rows, groups), dtype=np.uint32)
    for g in range(groups):
        part = x[:, g * GROUP:(g + 1) * GROUP]
        values = part.view(np.float32)
        nan = np.isnan(values).any(axis=1)
        magnitude = (part & np.uint32(0x7FFFFFFF)).view(np.float32)
        amax = np.where(nan, np.float32(0), np.max(np.where(np.isnan(magnitude), 0, magnitude),
                                                   axis=1)).astype(np.float32)
        amax_bits = amax.view(np.uint32)
        zero = (amax == 0) & ~nan
        scale = div(amax_bits, ONE_27)
        scale = np.where(nan, fn.F32_NAN, np.where(zero, 0, scale)).astype(np.uint32)
        tiny = (amax.astype(np.float64) < TINY)[:, None]
        shifted = np.where(tiny, mul(part, TWO_TO_64), part)
        shifted_amax = np.where(tiny[:, 0], mul(amax_bits, TWO_TO_64), amax_bits)
        reciprocal = div(ONE_27, shifted_amax)
        product = mul(shifted, reciprocal[:, None])
        skip = (nan | zero)[:, None]
        codes[:, g * GROUP:(g + 1) * GROUP] = np.where(skip, 0, product)
        scales[:, g] = scale
    return codes, scales


def scalars(params, p, count):
    return [np.uint32(params[p + i] & 0xFFFFFFFF) for i in range(count)]


def compute(vec, inputs, params):
    """FP32 bits of every output of one VECTOR, by output name."""
    op = vec.op
    x = inputs.get("x")
    y = inputs.get("y")
    u = inputs.get("u")
    v = inputs.get("v")
    if op == COPY:
        return {"z": fn.canonical_bits(x)}
    if op == ADD:
        return {"z": add(x, y)}
    if op == SUB:
        return {"z": sub(x, y)}
    if op == MUL:
        return {"z": mul(x, y)}
    if op == FMA:
        return {"z": fma(x, y, u)}
    if op in (MIN, MAX):
        return {"z": minmax(x, y, op == MAX)}
    if op == SCALE:
        (factor,) = scalars(params, vec.p, 1)
        return {"z": mul(factor, x)}
    if op == AXPY:
        (factor,) = scalars(params, vec.p, 1)
        return {"z": fma(factor, x, y)}
    if op == DIV:
        return {"z": div(x, y)}
    if op == SQRT:
        return {"z": sqrt(x)}
    if op == QUANT:
        codes, scale = quantize(x)
        return {"z": codes, "z2": scale}
    if op == DEQUANT:
        group = np.arange(vec.cols) // GROUP
        return {"z": mul(x, y[:, group])}
    if op == SGD:
        decay, momentum, neg_rate = scalars(params, vec.p, 3)
        g1 = fma(decay, x, y)
        m1 = fma(momentum, u, g1)
        w1 = fma(neg_rate, m1, x)
        return {"z": w1, "z2": m1}
    if op == ADAMW:
        beta1, one_beta1, beta2, one_beta2, rho, eps, delta = scalars(params, vec.p, 7)
        m1 = fma(beta1, u, mul(one_beta1, y))
        v1 = fma(beta2, v, mul(one_beta2, mul(y, y)))
        d = fma(sqrt(v1), rho, eps)
        q = div(m1, d)
        w1 = fma(delta, x, negate(q))
        return {"z": w1, "z2": m1, "z3": v1}
    raise fm.CaseError("operation %d has no result" % op)


def execute(model, vec):
    """Run one legal VECTOR on the model's unified memory. Returns True if it stored a NaN."""
    inputs = {o.name: load(model.umem, o, vec.rows) for o in vec.inputs}
    results = compute(vec, inputs, model.params)
    stored_nan = False
    for operand in vec.outputs:
        bits = results[operand.name]
        codes = vec.op == QUANT and operand.name == "z"
        if not codes and np.isnan(bits.view(np.float32)).any():
            stored_nan = True
        data = encode(operand, bits, quant_code=(vec.op == QUANT and operand.name == "z"))
        store(model.umem, operand, vec.rows, data)
    return stored_nan


# Host-side scalars


def f32_bits(value):
    """A float64 scalar rounded to FP32, as host software writes it into a PARAM."""
    return int(np.array([value], dtype=np.float64).astype(np.float32).view(np.uint32)[0])


def sgd_scalars(rate, decay, momentum):
    return [f32_bits(decay), f32_bits(momentum), f32_bits(-rate)]


def adamw_scalars(rate, decay, beta1, beta2, epsilon, step):
    correction = np.sqrt(1.0 - beta2 ** step)
    alpha = rate * correction / (1.0 - beta1 ** step)
    return [f32_bits(beta1), f32_bits(1.0 - beta1), f32_bits(beta2), f32_bits(1.0 - beta2),
            f32_bits(1.0 / alpha), f32_bits(epsilon * correction / alpha),
            f32_bits(1.0 - rate * decay)]
