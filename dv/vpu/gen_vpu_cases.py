#!/usr/bin/env python3
"""Writes VECTOR commands, memory images and expected results for tb_fnp_vpu."""

import argparse
import random
import struct

import softfloatpy as sf

BF16, FP32, INT8 = 0, 1, 2
SIZE = {BF16: 2, FP32: 4, INT8: 1}
NAN32 = 0x7FC00000
NAN16 = 0x7FC0

OPS = ["COPY", "ADD", "SUB", "MUL", "FMA", "MIN", "MAX", "SCALE", "AXPY", "DIV", "SQRT",
       "QUANT", "DEQUANT", "SGD", "ADAMW"]
OP_CODE = {name: code for code, name in enumerate(OPS)}

# Inputs, outputs and scalar count of every operation
INPUTS = {"COPY": "X", "ADD": "XY", "SUB": "XY", "MUL": "XY", "FMA": "XYU", "MIN": "XY",
          "MAX": "XY", "SCALE": "X", "AXPY": "XY", "DIV": "XY", "SQRT": "X", "QUANT": "X",
          "DEQUANT": "XY", "SGD": "XYU", "ADAMW": "XYUV"}
OUTPUTS = {"QUANT": ["Z", "Z2"], "SGD": ["Z", "Z2"], "ADAMW": ["Z", "Z2", "Z3"]}
ROLES = ["X", "Y", "U", "V", "Z", "Z2", "Z3"]


# FP32 through SoftFloat, on bit patterns


def f32(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def canon(bits):
    return NAN32 if is_nan(bits) else bits


def add(x, y):
    return canon(bits_of(sf.f32_add(f32(x), f32(y))))


def sub(x, y):
    return canon(bits_of(sf.f32_sub(f32(x), f32(y))))


def mul(x, y):
    return canon(bits_of(sf.f32_mul(f32(x), f32(y))))


def mul_add(x, y, z):
    return canon(bits_of(sf.f32_mul_add(f32(x), f32(y), f32(z))))


def div(x, y):
    return canon(bits_of(sf.f32_div(f32(x), f32(y))))


def sqrt(x):
    return canon(bits_of(sf.f32_sqrt(f32(x))))


def order_key(bits):
    return (~bits & 0xFFFFFFFF) if bits & 0x80000000 else (bits | 0x80000000)


def minimum(x, y):
    if is_nan(x) or is_nan(y):
        return NAN32
    return x if order_key(x) <= order_key(y) else y


def maximum(x, y):
    if is_nan(x) or is_nan(y):
        return NAN32
    return x if order_key(x) >= order_key(y) else y


def as_float(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def float_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


# Conversions


def load_value(raw, fmt):
    if fmt == BF16:
        return raw << 16
    if fmt == INT8:
        code = raw - 256 if raw & 0x80 else raw
        return float_bits(float(code))
    return raw


def to_int8(bits, lowest):
    if is_nan(bits):
        return 0
    value = as_float(bits)
    if value in (float("inf"), float("-inf")):
        return 127 if value > 0 else lowest
    whole = bits_of(sf.f32_round_to_int(f32(bits), sf.RoundingMode.NEAR_EVEN, False))
    code = int(as_float(whole))
    return max(lowest, min(127, code))


def store_value(bits, fmt, lowest=-128):
    if fmt == FP32:
        return canon(bits)
    if fmt == BF16:
        if is_nan(bits):
            return NAN16
        return int.from_bytes(sf.f32_to_bf16(f32(bits)).to_bytes(), "big")
    return to_int8(bits, lowest) & 0xFF


# Operand values


def random_fp32(rng, special):
    pick = rng.random()
    if pick < special:
        return rng.choice([0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000,
                           0xFFC12345, 0x00000001, 0x807FFFFF, 0x7F7FFFFF, 0x00400000])
    sign = rng.getrandbits(1) << 31
    exponent = max(1, min(254, int(rng.gauss(127, 12))))
    return sign | (exponent << 23) | rng.getrandbits(23)


def random_raw(rng, fmt, special):
    if fmt == INT8:
        return rng.getrandbits(8)
    bits = random_fp32(rng, special)
    return bits >> 16 if fmt == BF16 else bits


# Command construction


class Memory:
    """Word image of the unified memory, and the words a command may write."""

    def __init__(self, rng):
        self.rng = rng
        self.init = {}
        self.expect = {}
        self.next_free = rng.randrange(0, 64)

    def allocate(self, words):
        base = self.next_free
        self.next_free += words + self.rng.randrange(0, 9)
        assert self.next_free < 0xFF00, "memory image does not fit"
        return base

    def filler(self, addr):
        if addr not in self.init:
            self.init[addr] = self.rng.getrandbits(128)
        return self.init[addr]


def row_words(cols, fmt):
    return (cols * SIZE[fmt] + 15) // 16


def scale_row_words(cols):
    return ((cols + 31) // 32 + 3) // 4


def write_row(words, base, values, size):
    """values as integers of size bytes, packed little-endian from base, rest zero."""
    data = bytearray(len(words) * 16)
    for index, value in enumerate(values):
        data[index * size:(index + 1) * size] = value.to_bytes(size, "little")
    for word in range(len(words)):
        words[word] = int.from_bytes(data[16 * word:16 * word + 16], "little")


class Command:
    def __init__(self, rng, memory, op, rows, cols, fmts, tag, inplace=None, special=0.02,
                 values=None, params=None):
        self.op = op
        self.rows = rows
        self.cols = cols
        self.fmts = fmts
        self.tag = tag
        self.params = params or [float_bits(rng.uniform(-2, 2)) for _ in range(8)]
        self.operands = {}
        self.values = {}
        self.outputs = {}
        groups = (cols + 31) // 32
        for role in INPUTS[op]:
            fmt = fmts[role]
            scale = op == "DEQUANT" and role == "Y"
            words = scale_row_words(cols) if scale else row_words(cols, fmt)
            # An input may repeat one row with a pitch of 0, unless it is written in place
            pitch = rng.choice([words + gap for gap in (0, 0, 1, 3, 7)])
            if rng.random() < 0.15 and role not in (inplace or {}).values():
                pitch = 0
            base = memory.allocate((rows - 1) * pitch + words)
            self.operands[role] = (base, pitch, fmt)
            count = groups if scale else cols
            size = 4 if scale else SIZE[fmt]
            grid = []
            for row in range(rows):
                if pitch == 0 and row > 0:
                    raws = grid[0]
                elif values and role in values:
                    raws = values[role][row]
                elif scale:
                    raws = [random_fp32(rng, special) for _ in range(count)]
                else:
                    raws = [random_raw(rng, fmt, special) for _ in range(count)]
                grid.append(raws)
                addrs = [base + row * pitch + word for word in range(words)]
                row_image = [0] * words
                write_row(row_image, base, raws, size)
                # Bytes past the last column hold garbage, which the unit must ignore
                for index, addr in enumerate(addrs):
                    used_bytes = count * size - 16 * index
                    garbage = rng.getrandbits(128)
                    if used_bytes < 16:
                        keep = (1 << (8 * max(used_bytes, 0))) - 1
                        row_image[index] = (row_image[index] & keep) | (garbage & ~keep
                                                                         & ((1 << 128) - 1))
                    memory.init[addr] = row_image[index]
                for word in range(words, pitch):
                    memory.filler(base + row * pitch + word)
            self.values[role] = [[(load_value(raw, FP32) if scale else load_value(raw, fmt))
                                  for raw in raws] for raws in grid]
        for role in OUTPUTS.get(op, ["Z"]):
            fmt = fmts[role]
            scale = op == "QUANT" and role == "Z2"
            words = scale_row_words(cols) if scale else row_words(cols, fmt)
            if inplace and role in inplace:
                base, pitch, _ = self.operands[inplace[role]]
            else:
                pitch = words + rng.choice([0, 0, 2, 5]) if rows > 1 else rng.choice([0, words])
                base = memory.allocate((rows - 1) * pitch + words)
                for row in range(rows):
                    for word in range(pitch if rows > 1 else words):
                        memory.filler(base + row * pitch + word)
            self.operands[role] = (base, pitch, fmt)

    def compute(self):
        """Expected output rows as integers per element, and whether a NaN is stored."""
        op, p = self.op, self.params
        x = self.values.get("X")
        y = self.values.get("Y")
        u = self.values.get("U")
        v = self.values.get("V")
        out = {role: [] for role in OUTPUTS.get(op, ["Z"])}
        for row in range(self.rows):
            if op == "QUANT":
                codes, scales = [], []
                for start in range(0, self.cols, 32):
                    group = x[row][start:start + 32]
                    code, scale = quantize(group)
                    codes += code
                    scales.append(scale)
                out["Z"].append(codes)
                out["Z2"].append(scales)
                continue
            if op == "SGD":
                zs, ms = [], []
                for col in range(self.cols):
                    g1 = mul_add(p[0], x[row][col], y[row][col])
                    m1 = mul_add(p[1], u[row][col], g1)
                    ms.append(m1)
                    zs.append(mul_add(p[2], m1, x[row][col]))
                out["Z"].append(zs)
                out["Z2"].append(ms)
                continue
            if op == "ADAMW":
                zs, ms, vs = [], [], []
                for col in range(self.cols):
                    w, g, m, vv = x[row][col], y[row][col], u[row][col], v[row][col]
                    m1 = mul_add(p[0], m, mul(p[1], g))
                    v1 = mul_add(p[2], vv, mul(p[3], mul(g, g)))
                    d = mul_add(sqrt(v1), p[4], p[5])
                    q = div(m1, d)
                    zs.append(mul_add(p[6], w, q ^ 0x80000000))
                    ms.append(m1)
                    vs.append(v1)
                out["Z"].append(zs)
                out["Z2"].append(ms)
                out["Z3"].append(vs)
                continue
            zs = []
            for col in range(self.cols):
                a = x[row][col]
                b = y[row][col] if y and op != "DEQUANT" else None
                if op == "COPY":
                    z = canon(a)
                elif op == "ADD":
                    z = add(a, b)
                elif op == "SUB":
                    z = sub(a, b)
                elif op == "MUL":
                    z = mul(a, b)
                elif op == "FMA":
                    z = mul_add(a, b, u[row][col])
                elif op == "MIN":
                    z = minimum(a, b)
                elif op == "MAX":
                    z = maximum(a, b)
                elif op == "SCALE":
                    z = mul(p[0], a)
                elif op == "AXPY":
                    z = mul_add(p[0], a, b)
                elif op == "DIV":
                    z = div(a, b)
                elif op == "SQRT":
                    z = sqrt(a)
                else:
                    z = mul(a, y[row][col // 32])
                zs.append(z)
            out["Z"].append(zs)
        return out

    def emit(self, memory, abort_after=0, reset_after=0, perf=False):
        lines = []
        result = self.compute()
        nan = False
        for role, rows in result.items():
            base, pitch, fmt = self.operands[role]
            scale = self.op == "QUANT" and role == "Z2"
            size = 4 if scale else SIZE[fmt]
            words = scale_row_words(self.cols) if scale else row_words(self.cols, fmt)
            for row, values in enumerate(rows):
                stored = []
                for value in values:
                    if scale:
                        stored.append(canon(value))
                    else:
                        stored.append(store_value(value, fmt, -127 if self.op == "QUANT" else -128))
                    if (scale or self.op != "QUANT") and is_nan(value):
                        nan = True
                image = [0] * words
                write_row(image, base, stored, size)
                for word in range(words):
                    memory.expect[base + row * pitch + word] = image[word]
        accesses = 0
        groups = (self.cols + 31) // 32
        for role in list(INPUTS[self.op]) + OUTPUTS.get(self.op, ["Z"]):
            scaled = (self.op == "DEQUANT" and role == "Y") or (self.op == "QUANT" and role == "Z2")
            accesses += self.rows * ((groups + 3) // 4 if scaled else groups)
        lines.append(f"case {OP_CODE[self.op]} {self.rows} {self.cols} {self.tag} {accesses} "
                     f"{int(nan)} {abort_after} {reset_after} {int(perf)}")
        for index, role in enumerate(ROLES):
            base, pitch, fmt = self.operands.get(role, (0, 0, FP32))
            used = int(role in self.operands)
            lines.append(f"operand {index} {used} {base:x} {pitch:x} {fmt}")
        for index, value in enumerate(self.params):
            lines.append(f"param {index} {value:08x}")
        return lines


def quantize(group):
    if any(is_nan(value) for value in group):
        return [0] * len(group), NAN32
    amax = max(group, key=lambda value: value & 0x7FFFFFFF) & 0x7FFFFFFF
    if amax == 0:
        return [0] * len(group), 0
    scale = div(amax, float_bits(127.0))
    if amax < 0x03800000:
        two64 = float_bits(2.0 ** 64)
        group = [mul(value, two64) for value in group]
        amax = mul(amax, two64)
    r = div(float_bits(127.0), amax)
    return [mul(value, r) for value in group], scale


# Test suites


def formats_for(rng, op):
    fp = [BF16, FP32]
    if op == "QUANT":
        return {"X": rng.choice(fp), "Z": INT8, "Z2": FP32}
    if op == "DEQUANT":
        return {"X": INT8, "Y": FP32, "Z": rng.choice(fp)}
    choices = fp if op in ("SGD", "ADAMW") else [BF16, FP32, INT8]
    return {role: rng.choice(choices) for role in ROLES}


def adamw_params(rng):
    beta1, beta2 = 0.9, 0.999
    eta, lam, eps, t = rng.choice([1e-3, 3e-4]), 0.01, 1e-8, rng.randrange(1, 50)
    alpha = eta * (1 - beta2 ** t) ** 0.5 / (1 - beta1 ** t)
    values = [beta1, 1 - beta1, beta2, 1 - beta2, 1 / alpha,
              eps * (1 - beta2 ** t) ** 0.5 / alpha, 1 - eta * lam, 0.0]
    return [float_bits(value) for value in values]


def optimizer_values(rng, op, rows, cols, fmts):
    def grid(scale, positive=False):
        rows_out = []
        for _ in range(rows):
            row = []
            for _ in range(cols):
                value = abs(rng.gauss(0, scale)) if positive else rng.gauss(0, scale)
                bits = float_bits(value)
                row.append(bits)
            rows_out.append(row)
        return rows_out

    values = {"X": grid(1.0), "Y": grid(0.1), "U": grid(0.01)}
    if op == "ADAMW":
        values["V"] = grid(0.001, positive=True)
    for role in values:
        if fmts[role] == BF16:
            values[role] = [[bits >> 16 for bits in row] for row in values[role]]
    return values


def quant_values(rng, rows, cols, fmt):
    result = []
    for _ in range(rows):
        row = []
        for start in range(0, cols, 32):
            kind = rng.choice(["normal", "normal", "zero", "tiny", "nan", "inf", "subnormal"])
            for _ in range(min(32, cols - start)):
                if kind == "zero":
                    bits = rng.choice([0, 0x80000000])
                elif kind == "tiny":
                    bits = (rng.getrandbits(1) << 31) | (rng.randrange(1, 7) << 23) \
                        | rng.getrandbits(23)
                elif kind == "subnormal":
                    bits = (rng.getrandbits(1) << 31) | rng.getrandbits(20)
                else:
                    bits = random_fp32(rng, 0.0)
                row.append(bits)
            if kind in ("nan", "inf"):
                position = len(row) - 1 - rng.randrange(0, min(32, cols - start))
                row[position] = NAN32 if kind == "nan" else 0xFF800000
        if fmt == BF16:
            row = [bits >> 16 for bits in row]
        result.append(row)
    return result


def suite(rng, test, memory, first_tag):
    commands = []
    tag = first_tag

    def add_command(op, rows, cols, **kwargs):
        nonlocal tag
        fmts = kwargs.pop("fmts", None) or formats_for(rng, op)
        command = Command(rng, memory, op, rows, cols, fmts, tag % 8, **kwargs)
        tag += 1
        commands.append(command)
        return command

    if test == "ops":
        for op in OPS:
            for _ in range(3):
                rows = rng.randrange(1, 4)
                cols = rng.choice([1, 7, 31, 32, 33, 64, 70, 95, 130])
                kwargs = {}
                fmts = formats_for(rng, op)
                if op == "ADAMW":
                    kwargs["params"] = adamw_params(rng)
                    kwargs["values"] = optimizer_values(rng, op, rows, cols, fmts)
                if op == "SGD":
                    kwargs["params"] = [float_bits(1e-4), float_bits(0.9), float_bits(-0.01)] \
                        + [0] * 5
                if op == "QUANT":
                    kwargs["values"] = {"X": quant_values(rng, rows, cols, fmts["X"])}
                add_command(op, rows, cols, fmts=fmts, **kwargs)
    elif test == "random":
        for _ in range(60):
            op = rng.choice(OPS)
            rows, cols = rng.randrange(1, 7), rng.randrange(1, 300)
            kwargs = {"special": rng.choice([0.0, 0.02, 0.2])}
            fmts = formats_for(rng, op)
            if op == "ADAMW":
                kwargs["params"] = adamw_params(rng)
            add_command(op, rows, cols, fmts=fmts, **kwargs)
    elif test == "formats":
        for op in ["COPY", "ADD", "FMA", "MIN", "DIV"]:
            for fmt in [BF16, FP32, INT8]:
                for out_fmt in [BF16, FP32, INT8]:
                    fmts = {role: fmt for role in ROLES}
                    fmts["Z"] = out_fmt
                    add_command(op, rng.randrange(1, 3), rng.choice([5, 40, 100]), fmts=fmts,
                                special=0.1)
    elif test == "inplace":
        for op, pairs in [("ADAMW", {"Z": "X", "Z2": "U", "Z3": "V"}), ("SGD", {"Z": "X", "Z2": "U"}),
                          ("ADD", {"Z": "X"}), ("SCALE", {"Z": "X"})]:
            rows, cols = rng.randrange(2, 4), rng.choice([40, 77, 96])
            fmts = formats_for(rng, op)
            for out, src in pairs.items():
                fmts[out] = fmts[src]
            kwargs = {"inplace": pairs}
            if op == "ADAMW":
                kwargs["params"] = adamw_params(rng)
                kwargs["values"] = optimizer_values(rng, op, rows, cols, fmts)
            add_command(op, rows, cols, fmts=fmts, **kwargs)
    elif test == "quant":
        for _ in range(6):
            rows, cols = rng.randrange(1, 4), rng.choice([32, 45, 128, 160, 200])
            fmts = formats_for(rng, "QUANT")
            add_command("QUANT", rows, cols, fmts=fmts,
                        values={"X": quant_values(rng, rows, cols, fmts["X"])})
            add_command("DEQUANT", rows, cols, special=0.05)
    elif test == "nan":
        for op in ["ADD", "DIV", "SQRT", "ADAMW", "COPY", "QUANT"]:
            for special in [0.0, 0.3]:
                fmts = formats_for(rng, op)
                if op == "COPY":
                    fmts["Z"] = INT8 if special else FP32
                kwargs = {"special": special}
                if op == "ADAMW":
                    kwargs["params"] = adamw_params(rng)
                    if not special:
                        kwargs["values"] = optimizer_values(rng, op, 2, 40, fmts)
                if op == "QUANT" and not special:
                    kwargs["values"] = {"X": [[float_bits(rng.gauss(0, 1)) >> (16 if fmts["X"] == BF16 else 0)
                                               for _ in range(40)] for _ in range(2)]}
                add_command(op, 2, 40, fmts=fmts, **kwargs)
    elif test in ("abort", "reset"):
        fmts = formats_for(rng, "ADAMW")
        first = add_command("ADAMW", 12, 256, fmts=fmts, params=adamw_params(rng),
                            values=optimizer_values(rng, "ADAMW", 12, 256, fmts))
        first.interrupt = (test, rng.randrange(150, 400))
        add_command("ADD", 2, 50)
        add_command("QUANT", 2, 64, values={"X": quant_values(rng, 2, 64, fmts["X"])},
                    fmts={"X": fmts["X"], "Z": INT8, "Z2": FP32})
    elif test == "perf":
        fmts = {role: FP32 for role in ROLES}
        for rows in [4, 16]:
            add_command("ADAMW", rows, 256, fmts=fmts, params=adamw_params(rng),
                        values=optimizer_values(rng, "ADAMW", rows, 256, fmts)).perf = True
        qfmts = {"X": BF16, "Z": INT8, "Z2": FP32}
        for rows in [4, 16]:
            add_command("QUANT", rows, 512, fmts=qfmts,
                        values={"X": quant_values(rng, rows, 512, BF16)}).perf = True
    elif test == "b2b":
        # Batches of independent commands handed to the unit back to back
        def small(op, special=0.02):
            rows, cols = rng.randrange(1, 5), rng.randrange(1, 33)
            fmts = formats_for(rng, op)
            kwargs = {"special": special}
            if op == "ADAMW":
                kwargs["params"] = adamw_params(rng)
                kwargs["values"] = optimizer_values(rng, op, rows, cols, fmts)
            if op == "SGD":
                kwargs["params"] = [float_bits(1e-4), float_bits(0.9), float_bits(-0.01)] + [0] * 5
            if op == "QUANT":
                kwargs["values"] = {"X": quant_values(rng, rows, cols, fmts["X"])}
            return add_command(op, rows, cols, fmts=fmts, **kwargs)

        def batch(members, perf=False, interrupt=None):
            members[0].batch = (len(members), perf, interrupt)

        fp = {role: FP32 for role in ROLES}
        # Measured: eight mixed commands, three of them large, on a port that is always ready
        for _ in range(2):
            kinds = ["small"] * 5 + ["ADAMW", "QUANT", "ADD"]
            rng.shuffle(kinds)
            members = []
            for kind in kinds:
                if kind == "ADAMW":
                    members.append(add_command("ADAMW", 4, 256, fmts=fp, params=adamw_params(rng),
                                               values=optimizer_values(rng, "ADAMW", 4, 256, fp)))
                elif kind == "QUANT":
                    members.append(add_command("QUANT", 4, 512,
                                               fmts={"X": BF16, "Z": INT8, "Z2": FP32},
                                               values={"X": quant_values(rng, 4, 512, BF16)}))
                elif kind == "ADD":
                    members.append(add_command("ADD", 8, 128))
                else:
                    members.append(small(rng.choice(OPS)))
            batch(members, perf=True)
        # Short commands behind the longest programs, every pair of program kinds
        for first in ["ADAMW", "QUANT", "SQRT", "SGD", "COPY", "MIN"]:
            members = [small(first)] + [small(op) for op in
                                        rng.sample(["COPY", "MAX", "DIV", "QUANT", "DEQUANT",
                                                    "SGD", "ADAMW", "FMA"], 3)]
            batch(members, perf=True)
        # Random batches with NaNs, on a port that stalls
        for _ in range(6):
            members = [small(rng.choice(OPS), special=rng.choice([0.0, 0.05, 0.3]))
                       for _ in range(rng.randrange(2, 7))]
            batch(members)
        # NaN in both commands in the unit, and in only the newer one
        members = [small("ADD", special=0.5), small("SQRT", special=0.5)]
        batch(members)
        members = [small("ADAMW", special=0.0), small("COPY", special=0.5)]
        batch(members)
        # Abort and reset while two commands are in the unit
        for kind in ["abort", "reset"]:
            for after in [3, 20, 60]:
                fmts = formats_for(rng, "ADAMW")
                members = [add_command("ADAMW", 2, 64, fmts=fmts, params=adamw_params(rng),
                                       values=optimizer_values(rng, "ADAMW", 2, 64, fmts)),
                           small(rng.choice(["COPY", "QUANT", "DIV"])),
                           small("ADD")]
                batch(members, interrupt=(kind, after))
    elif test == "lanes":
        # Columns 8 to 31 of a beat, which reach the lanes only in later passes
        # when the unit has fewer than 32 lanes
        fp = {role: FP32 for role in ROLES}
        add_command("COPY", 1, 32, fmts=fp,
                    values={"X": [[float_bits(float(value)) for value in range(1, 33)]]})
        # Every operation in every input format it takes, on rows of three beats
        # whose last beat has 6 columns
        for op in OPS:
            for fmt in input_formats(op):
                fmts = formats_for(rng, op)
                for role in INPUTS[op]:
                    if not (op == "DEQUANT" and role == "Y"):
                        fmts[role] = fmt
                kwargs = {"special": 0.05}
                if op == "ADAMW":
                    kwargs["params"] = adamw_params(rng)
                    kwargs["values"] = optimizer_values(rng, op, 3, 70, fmts)
                if op == "SGD":
                    kwargs["params"] = [float_bits(1e-4), float_bits(0.9), float_bits(-0.01)] \
                        + [0] * 5
                if op == "QUANT":
                    kwargs["values"] = {"X": quant_values(rng, 3, 70, fmt)}
                add_command(op, 3, 70, fmts=fmts, **kwargs)
        # A single NaN in one column of an otherwise NaN-free command
        for op in OPS:
            if op == "DEQUANT":
                continue
            for column in (8, 15, 20, 31, 37):
                fmts = formats_for(rng, op)
                fmts["X"] = rng.choice([BF16, FP32])
                kwargs = {"values": nan_free_values(rng, op, 40, fmts, column)}
                if op == "ADAMW":
                    kwargs["params"] = adamw_params(rng)
                if op == "SGD":
                    kwargs["params"] = [float_bits(1e-4), float_bits(0.9), float_bits(-0.01)] \
                        + [0] * 5
                add_command(op, 1, 40, fmts=fmts, **kwargs)
        # QUANT groups whose largest magnitude lies in the last columns of the
        # group, in the last pass at 8 or 16 lanes, normal and small groups
        for fmt in (BF16, FP32):
            for first, last in ((24, 31), (16, 31), (8, 15)):
                for cols in (64, 45):
                    rows = 2
                    values = [quant_peak_row(rng, cols, first, last, small, fmt)
                              for small in (False, rng.random() < 0.5)[:rows]]
                    add_command("QUANT", rows, cols, fmts={"X": fmt, "Z": INT8, "Z2": FP32},
                                values={"X": values})
        # The scale of a QUANT whose last beat is short, right behind an SGD
        # whose second output is gathered over the passes
        sgd_params = [float_bits(1e-4), float_bits(0.9), float_bits(-0.01)] + [0] * 5
        for cols, rows, nan_column in ((8, 1, 5), (70, 2, 66), (20, 1, 3), (20, 1, None)):
            fmts = formats_for(rng, "SGD")
            members = [add_command("SGD", rows, 40, fmts=fmts, params=sgd_params,
                                   values=optimizer_values(rng, "SGD", rows, 40, fmts))]
            fmt = rng.choice([BF16, FP32])
            values = [quant_peak_row(rng, cols, 0, 31, False, fmt) for _ in range(rows)]
            if nan_column is not None:
                values[-1][nan_column] = NAN16 if fmt == BF16 else NAN32
            members.append(add_command("QUANT", rows, cols, fmts={"X": fmt, "Z": INT8, "Z2": FP32},
                                       values={"X": values}))
            members[0].batch = (len(members), False, None)
    elif test == "walk":
        # QUANT keeps the FMA busy every cycle and its program is longer than
        # that of ADD, so the walker passes over the ADD for the large QUANT.
        # The small QUANT reports while the large one is still walked, so the
        # ADD is then the oldest command, and it is passed over again for the
        # last QUANT.
        quant_formats = {"X": BF16, "Z": INT8, "Z2": FP32}
        members = []
        for op, rows, cols in (("QUANT", 1, 8), ("ADD", 1, 8), ("QUANT", 16, 256),
                               ("QUANT", 1, 8)):
            if op == "QUANT":
                members.append(add_command(op, rows, cols, fmts=quant_formats,
                                           values={"X": quant_values(rng, rows, cols, BF16)}))
            else:
                members.append(add_command(op, rows, cols))
        members[0].batch = (len(members), False, None)
    elif test == "alternate":
        # Measured batches whose operations alternate, so that every command
        # waits for the program of the one before it to clear the lanes
        fp = {role: FP32 for role in ROLES}
        qfmts = {"X": BF16, "Z": INT8, "Z2": FP32}
        for first, second, rows in (("QUANT", "ADAMW", 1), ("ADAMW", "SGD", 1),
                                    ("QUANT", "ADAMW", 4)):
            members = []
            for index in range(8):
                op = first if index % 2 == 0 else second
                kwargs = {}
                if op == "ADAMW":
                    kwargs["params"] = adamw_params(rng)
                    kwargs["values"] = optimizer_values(rng, op, rows, 32, fp)
                if op == "SGD":
                    kwargs["params"] = [float_bits(1e-4), float_bits(0.9), float_bits(-0.01)] \
                        + [0] * 5
                    kwargs["values"] = optimizer_values(rng, op, rows, 32, fp)
                if op == "QUANT":
                    kwargs["values"] = {"X": quant_values(rng, rows, 32, BF16)}
                members.append(add_command(op, rows, 32, fmts=qfmts if op == "QUANT" else fp,
                                           **kwargs))
            members[0].batch = (len(members), True, None)
        # Every unordered pair of operations, the one earlier in OPS first, at 4
        # rows and 1 row, and the pairs of the long programs also with the later
        # one first; the three batches above stand for their own pairs. Each
        # batch is written to one region from its own image, emitted just ahead
        # of it, so that the batches fit in the memory after the other suites.
        long_programs = {"ADAMW", "QUANT", "SGD", "DIV", "SQRT", "DEQUANT"}
        done = {("QUANT", "ADAMW", 1), ("ADAMW", "SGD", 1), ("QUANT", "ADAMW", 4)}
        orders = []
        for index, first in enumerate(OPS):
            for second in OPS[index + 1:]:
                pairs = [(first, second)]
                if first in long_programs and second in long_programs:
                    pairs.append((second, first))
                orders += [(a, b, rows) for a, b in pairs for rows in (4, 1)
                           if (a, b, rows) not in done]
        # A suite after this one allocates above every batch's region
        region_top = memory.next_free

        def own_region_batch(label, plan, spacing=0):
            nonlocal region_top
            top = region_batch(rng, memory, label, plan, spacing,
                               lambda op, rows, cols: alternate_command(rng, add_command, op,
                                                                        rows, cols))
            region_top = max(region_top, top)

        for first, second, rows in orders:
            own_region_batch(f"batch_{first.lower()}_{second.lower()}_{rows}",
                             [(first if index % 2 == 0 else second, rows, 32)
                              for index in range(8)])

        # A long ADAMW behind one QUANT and ahead of six more
        own_region_batch("batch_quant_then_adamw_4x256",
                         [("QUANT", 4, 32), ("ADAMW", 4, 256)] + [("QUANT", 4, 32)] * 6)

        # A lone ADAMW 1 x 32 among QUANT 4 x 32, at position 2, then at 2 and 6
        for positions in ((2,), (2, 6)):
            own_region_batch("batch_quant_with_adamw_1_at_" + "_".join(map(str, positions)),
                             [("ADAMW", 1, 32) if index + 1 in positions else ("QUANT", 4, 32)
                              for index in range(8)])

        # Commands handed over only every 4 or 12 cycles, slower than the unit takes them
        for first, second, rows in (("QUANT", "ADAMW", 1), ("QUANT", "ADAMW", 4),
                                    ("ADAMW", "SGD", 4)):
            for spacing in (4, 12):
                own_region_batch(f"batch_{first.lower()}_{second.lower()}_{rows}_every_{spacing}",
                                 [(first if index % 2 == 0 else second, rows, 32)
                                  for index in range(8)], spacing)
        memory.next_free = region_top
    elif test == "mix":
        # Measured batches of eight commands of random operations and formats,
        # 1 to 4 rows of 1 to 32 columns with up to three larger ones, each on
        # a region of its own as in the alternate suite
        region_top = memory.next_free
        for number in range(MIX_BATCHES):
            plan = [(rng.choice(OPS), rng.randrange(1, 5), rng.randrange(1, 33))
                    for _ in range(8)]
            for index in rng.sample(range(8), rng.choice([0, 0, 1, 1, 2, 3])):
                plan[index] = (plan[index][0], rng.randrange(1, 9), rng.randrange(33, 513))
            top = region_batch(rng, memory, f"batch_mix_{number}", plan, 0,
                               lambda op, rows, cols: mixed_command(rng, add_command, op,
                                                                    rows, cols))
            region_top = max(region_top, top)
        # The mixes of least margin that a search over such batches found, then
        # variants in which an older command of another operation waits while
        # the last ADAMW commands of a group are still to be walked
        for number, plan in enumerate(MIX_FOUND):
            top = region_batch(rng, memory, f"batch_mix_found_{number}", plan, 0,
                               lambda op, rows, cols: mixed_command(rng, add_command, op,
                                                                    rows, cols))
            region_top = max(region_top, top)
        # A short SQRT that the walker passes over for five large ADAMW
        # commands, so that its report waits for theirs
        top = region_batch(rng, memory, "batch_mix_held", MIX_HELD, 0,
                           lambda op, rows, cols: mixed_command(rng, add_command, op, rows, cols))
        region_top = max(region_top, top)
        memory.next_free = region_top
    elif test == "stream":
        # Streams of 64 commands handed over back to back, so that the unit
        # holds eight and takes the next as each reports. The first and the
        # held one see a port that is always ready, the second a stalling one.
        # The held one starts with the batch whose SQRT waits for five large
        # ADAMW commands.
        region_top = memory.next_free
        streams = [("stream_0", stream_plan(rng, 64), True),
                   ("stream_1", stream_plan(rng, 64), False),
                   ("stream_held", MIX_HELD + stream_plan(rng, 56), True)]
        for label, plan, quiet in streams:
            top = region_batch(rng, memory, label, plan, 0,
                               lambda op, rows, cols: mixed_command(rng, add_command, op,
                                                                    rows, cols),
                               perf=quiet, stream=True)
            region_top = max(region_top, top)
        memory.next_free = region_top
    else:
        raise SystemExit(f"unknown test {test}")
    return commands


def stream_plan(rng, length):
    """Runs of ADAMW or QUANT commands with short commands of shorter programs
    between them, which the walker passes over, and a few commands of any
    operation after each run, shaped as in the mixed batches."""
    plan = []
    while len(plan) < length:
        op = rng.choice(["ADAMW", "QUANT"])
        for _ in range(rng.randrange(2, 6)):
            plan.append((op, rng.randrange(1, 5), rng.randrange(1, 33)))
            for _ in range(rng.choice([0, 1, 1, 2])):
                plan.append((rng.choice(STREAM_SHORT), rng.randrange(1, 3), rng.randrange(1, 33)))
        for _ in range(rng.randrange(0, 4)):
            plan.append((rng.choice(OPS), rng.randrange(1, 5), rng.randrange(1, 33)))
    plan = plan[:length]
    # Up to three larger commands in every eight
    for start in range(0, length, 8):
        places = range(start, min(start + 8, length))
        for index in rng.sample(places, min(len(places), rng.choice([0, 0, 1, 1, 2, 3]))):
            plan[index] = (plan[index][0], rng.randrange(1, 9), rng.randrange(33, 513))
    return plan


def region_batch(rng, memory, label, plan, spacing, make_command, perf=True, stream=False):
    """A batch built by make_command(op, rows, cols) from an address near 0, with an
    image of its own that is written just ahead of it, measured on a port that is
    always ready where perf is set. Returns the top of its region."""
    shared_image = memory.init
    memory.init = {}
    memory.next_free = rng.randrange(0, 64)
    members = [make_command(op, rows, cols) for op, rows, cols in plan]
    members[0].batch = (len(members), perf, None)
    members[0].stream = stream
    members[0].label = label
    members[0].spacing = spacing
    members[0].image = memory.init
    memory.init = shared_image
    return memory.next_free


def mixed_command(rng, add_command, op, rows, cols):
    """One command of a mixed batch, in formats that op takes, with NaNs and other
    special values in some."""
    fmts = formats_for(rng, op)
    kwargs = {"special": rng.choice([0.0, 0.02, 0.2])}
    if op == "ADAMW":
        kwargs["params"] = adamw_params(rng)
        kwargs["values"] = optimizer_values(rng, op, rows, cols, fmts)
    if op == "SGD":
        kwargs["params"] = [float_bits(1e-4), float_bits(0.9), float_bits(-0.01)] + [0] * 5
    if op == "QUANT":
        kwargs["values"] = {"X": quant_values(rng, rows, cols, fmts["X"])}
    return add_command(op, rows, cols, fmts=fmts, **kwargs)


def alternate_command(rng, add_command, op, rows, cols=32):
    """One command of cols FP32 columns for the measured batches of the alternate suite,
    QUANT from BF16 to INT8 codes and FP32 scales, DEQUANT from INT8 codes and FP32
    scales to FP32."""
    fmts = {role: FP32 for role in ROLES}
    kwargs = {}
    if op == "QUANT":
        fmts = {"X": BF16, "Z": INT8, "Z2": FP32}
        kwargs["values"] = {"X": quant_values(rng, rows, cols, BF16)}
    if op == "DEQUANT":
        fmts = {"X": INT8, "Y": FP32, "Z": FP32}
    if op == "ADAMW":
        kwargs["params"] = adamw_params(rng)
        kwargs["values"] = optimizer_values(rng, op, rows, cols, fmts)
    if op == "SGD":
        kwargs["params"] = [float_bits(1e-4), float_bits(0.9), float_bits(-0.01)] + [0] * 5
        kwargs["values"] = optimizer_values(rng, op, rows, cols, fmts)
    return add_command(op, rows, cols, fmts=fmts, **kwargs)


def input_formats(op):
    if op == "DEQUANT":
        return [INT8]
    if op in ("QUANT", "SGD", "ADAMW"):
        return [BF16, FP32]
    return [BF16, FP32, INT8]


def nan_free_values(rng, op, cols, fmts, column):
    """Inputs of one row that give no NaN anywhere, then a NaN in X at column."""
    if op == "ADAMW":
        values = {role: rows[0] for role, rows in optimizer_values(rng, op, 1, cols, fmts).items()}
    else:
        values = {}
        for role in INPUTS[op]:
            row = []
            for _ in range(cols):
                # Magnitudes in [0.5, 2), positive for SQRT, so that no operation
                # overflows or meets an invalid case
                sign = 0 if op == "SQRT" else rng.getrandbits(1) << 31
                bits = sign | (rng.choice([126, 127]) << 23) | rng.getrandbits(23)
                if fmts[role] == BF16:
                    bits >>= 16
                elif fmts[role] == INT8:
                    bits = rng.randrange(1, 128)
                row.append(bits)
            values[role] = row
    values["X"][column] = NAN16 if fmts["X"] == BF16 else NAN32
    return {role: [row] for role, row in values.items()}


def quant_peak_row(rng, cols, first, last, small, fmt):
    """One QUANT row whose groups each have their largest magnitude in columns
    first to last of the group (or in the group's last column, if it is shorter)."""
    row = []
    for start in range(0, cols, 32):
        width = min(32, cols - start)
        peak = rng.randrange(min(first, width - 1), min(last, width - 1) + 1)
        for index in range(width):
            sign = rng.getrandbits(1) << 31
            if small:
                exponent = 6 if index == peak else rng.randrange(1, 6)
                mantissa = 0x7F0000 if index == peak else rng.getrandbits(23)
            else:
                exponent = 133 if index == peak else rng.randrange(118, 132)
                mantissa = 0x400000 if index == peak else rng.getrandbits(23)
            row.append(sign | (exponent << 23) | mantissa)
    if fmt == BF16:
        row = [bits >> 16 for bits in row]
    return row


MIX_BATCHES = 200
MIX_FOUND = [
    [("SQRT", 3, 2), ("SQRT", 1, 3), ("SCALE", 3, 19), ("DEQUANT", 1, 17), ("SCALE", 1, 1),
     ("ADAMW", 3, 32), ("ADAMW", 4, 32), ("ADAMW", 4, 32)],
    [("SQRT", 3, 11), ("DIV", 1, 16), ("SCALE", 3, 19), ("DEQUANT", 1, 17), ("SCALE", 1, 1),
     ("ADAMW", 3, 29), ("ADAMW", 4, 30), ("ADAMW", 4, 9)],
    [("QUANT", 3, 27), ("SQRT", 8, 22), ("ADAMW", 1, 6), ("SQRT", 6, 123), ("ADAMW", 4, 13),
     ("ADAMW", 2, 419), ("SQRT", 4, 5), ("ADAMW", 2, 29)],
    [("SGD", 3, 1), ("SQRT", 8, 19), ("ADAMW", 1, 6), ("SQRT", 6, 123), ("QUANT", 2, 24),
     ("ADAMW", 2, 508), ("SQRT", 2, 5), ("ADAMW", 4, 29)],
    [("QUANT", 2, 16), ("ADAMW", 2, 29), ("SQRT", 6, 121), ("ADAMW", 1, 12), ("COPY", 4, 13),
     ("ADAMW", 2, 387), ("QUANT", 1, 74), ("ADAMW", 2, 27)],
    [("QUANT", 2, 16), ("ADAMW", 2, 29), ("SQRT", 6, 121), ("ADAMW", 1, 12), ("COPY", 4, 13),
     ("QUANT", 1, 74), ("ADAMW", 2, 387), ("ADAMW", 2, 27)],
    [("QUANT", 2, 16), ("ADAMW", 2, 29), ("SQRT", 6, 121), ("ADAMW", 1, 12), ("SGD", 4, 11),
     ("ADAMW", 2, 387), ("QUANT", 1, 74), ("ADAMW", 2, 27)],
    [("SQRT", 3, 11), ("ADAMW", 2, 27), ("SQRT", 6, 121), ("ADAMW", 1, 7), ("COPY", 3, 1),
     ("ADAMW", 2, 387), ("QUANT", 1, 74), ("ADAMW", 3, 29)],
    [("DIV", 2, 16), ("ADAMW", 2, 29), ("SQRT", 6, 121), ("ADAMW", 1, 12), ("COPY", 4, 13),
     ("ADAMW", 2, 387), ("QUANT", 1, 74), ("ADAMW", 2, 27)],
    [("QUANT", 2, 16), ("ADAMW", 2, 29), ("SQRT", 6, 121), ("ADAMW", 1, 12), ("COPY", 1, 1),
     ("ADAMW", 2, 387), ("COPY", 1, 1), ("ADAMW", 2, 27)],
    [("QUANT", 2, 16), ("ADAMW", 2, 29), ("QUANT", 6, 121), ("ADAMW", 1, 12), ("COPY", 4, 13),
     ("ADAMW", 2, 387), ("QUANT", 1, 74), ("ADAMW", 2, 27)],
    [("QUANT", 2, 16), ("ADAMW", 2, 29), ("QUANT", 1, 74), ("ADAMW", 1, 12), ("COPY", 4, 13),
     ("ADAMW", 2, 387), ("SQRT", 6, 121), ("ADAMW", 2, 27)],
    [("QUANT", 2, 16), ("ADAMW", 2, 29), ("SQRT", 6, 121), ("ADAMW", 1, 12), ("ADAMW", 2, 387),
     ("QUANT", 1, 74), ("ADAMW", 2, 27), ("ADAMW", 1, 20)],
    [("QUANT", 2, 16), ("ADAMW", 2, 29), ("SQRT", 6, 121), ("ADAMW", 1, 12), ("COPY", 4, 13),
     ("ADAMW", 2, 387), ("QUANT", 1, 74), ("ADAMW", 2, 200)],
    [("QUANT", 2, 16), ("ADAMW", 2, 29), ("QUANT", 6, 121), ("ADAMW", 1, 12), ("COPY", 4, 13),
     ("ADAMW", 2, 387), ("SQRT", 1, 74), ("ADAMW", 2, 200)],
    [("QUANT", 2, 6), ("ADAMW", 2, 27), ("QUANT", 5, 116), ("ADAMW", 1, 12), ("SGD", 4, 11),
     ("ADAMW", 2, 387), ("SQRT", 6, 121), ("ADAMW", 2, 29)],
    [("QUANT", 2, 16), ("ADAMW", 2, 29), ("QUANT", 1, 74), ("COPY", 4, 13), ("ADAMW", 1, 12),
     ("SQRT", 6, 121), ("ADAMW", 2, 387), ("ADAMW", 2, 27)],
    [("QUANT", 2, 16), ("ADAMW", 2, 32), ("QUANT", 1, 74), ("ADAMW", 1, 12), ("ADAMW", 4, 13),
     ("QUANT", 6, 121), ("ADAMW", 2, 387), ("ADAMW", 2, 27)],
    [("QUANT", 2, 16), ("ADAMW", 2, 27), ("QUANT", 2, 306), ("SGD", 4, 11), ("ADAMW", 1, 12),
     ("ADAMW", 2, 387), ("MAX", 6, 121), ("ADAMW", 2, 29)],
    [("QUANT", 2, 12), ("ADAMW", 2, 27), ("QUANT", 1, 74), ("ADAMW", 1, 12), ("ADAMW", 2, 387),
     ("SGD", 4, 11), ("SQRT", 5, 52), ("ADAMW", 2, 29)],
    [("SCALE", 2, 19), ("ADD", 4, 7), ("QUANT", 1, 26), ("MAX", 3, 12), ("SUB", 1, 31),
     ("QUANT", 6, 512), ("QUANT", 4, 2), ("ADAMW", 1, 27)],
    [("SQRT", 3, 2), ("SQRT", 1, 3), ("SCALE", 3, 19), ("DEQUANT", 1, 17), ("SCALE", 1, 1),
     ("ADAMW", 3, 32), ("ADAMW", 1, 21), ("ADAMW", 4, 32)],
]

# Short commands of shorter programs than ADAMW and QUANT, SQRT and COPY the most often
STREAM_SHORT = ["SQRT", "COPY", "SQRT", "COPY", "DIV", "MIN", "ADD", "SCALE", "DEQUANT", "SGD"]

MIX_HELD = [("ADAMW", 1, 32), ("SQRT", 1, 32)] + [("ADAMW", 4, 256)] * 5 + [("COPY", 1, 1)]

SUITES = ["ops", "random", "formats", "inplace", "quant", "nan", "abort", "reset", "perf", "b2b",
          "lanes", "walk"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", required=True,
                        help="suites separated by commas, all standing for every suite but "
                        "alternate, mix and stream")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(f"{args.test}:{args.seed}")
    memory = Memory(rng)
    commands = []
    tests = []
    for name in args.test.split(","):
        tests += SUITES if name == "all" else [name]
    for test in tests:
        commands += suite(rng, test, memory, len(commands))
    lines = []
    for command in commands:
        kind, after = getattr(command, "interrupt", ("", 0))
        # A batch with an image of its own finds it in place as it starts
        for addr, data in sorted(getattr(command, "image", {}).items()):
            lines.append(f"init {addr:x} {data:032x}")
        if hasattr(command, "batch"):
            count, perf, interrupt = command.batch
            batch_kind, batch_after = interrupt or ("", 0)
            stream = int(getattr(command, "stream", False))
            lines.append(f"batch {count} {int(perf)} {batch_after if batch_kind == 'abort' else 0} "
                         f"{batch_after if batch_kind == 'reset' else 0} "
                         f"{getattr(command, 'spacing', 0)} {stream}")
            if hasattr(command, "label"):
                lines.append(f"label {command.label}")
        before = dict(memory.expect)
        memory.expect = {}
        lines += command.emit(memory, after if kind == "abort" else 0,
                              after if kind == "reset" else 0, getattr(command, "perf", False))
        for addr, data in sorted(memory.expect.items()):
            lines.append(f"expect {addr:x} {data:032x}")
        memory.expect.update(before)
        lines.append("end")
    # The image goes first, so that every command reads what the generator wrote;
    # a batch with an image of its own has it written just ahead of it
    image = [f"init {addr:x} {data:032x}" for addr, data in sorted(memory.init.items())]
    with open(args.out, "w") as handle:
        handle.write("\n".join(image + lines) + "\nfinish\n")


if __name__ == "__main__":
    main()
