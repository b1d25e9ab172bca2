#!/usr/bin/env python3
"""Self-test of the reference model against SoftFloat and float64 NumPy."""

import sys

import numpy as np

import ml_dtypes

import cases
import fnp_model as fm
import fnp_numerics as fn
import fnp_vector as fv
import tiling_cases  # noqa: F401, registers the tiling_ cases
import vector_cases  # noqa: F401, registers the vector_ cases
import vector_mix_cases  # noqa: F401, registers perf_vector_mix


def special_f32(rng, count):
    """FP32 bit patterns weighted toward zeros, subnormals, infinities, NaN and ties."""
    kinds = rng.integers(0, 8, count)
    bits = rng.integers(0, 1 << 32, count, dtype=np.uint64).astype(np.uint32)
    bits[kinds == 0] &= 0x807FFFFF
    bits[kinds == 1] = (bits[kinds == 1] & 0x80000000) | 0x7F800000
    bits[kinds == 2] = (bits[kinds == 2] & 0x807FFFFF) | 0x7F800000
    bits[kinds == 3] &= 0x80000000
    bits[kinds == 4] = (bits[kinds == 4] & 0x8000FFFF) | 0x3F800000
    return bits


def special_bf16(rng, count):
    kinds = rng.integers(0, 6, count)
    bits = rng.integers(0, 1 << 16, count).astype(np.uint16)
    bits[kinds == 0] &= 0x807F
    bits[kinds == 1] = (bits[kinds == 1] & 0x8000) | 0x7F80
    bits[kinds == 2] &= 0x8000
    bits[kinds == 3] = (bits[kinds == 3] & 0x80FF) | 0x0000
    return bits


def check_add(rng, count):
    x = special_f32(rng, count)
    y = special_f32(rng, count)
    # Exact negations make x + (-x) cases
    y[: count // 8] = x[: count // 8] ^ 0x80000000
    got = fn.fp32_add(x.view(np.float32), y.view(np.float32)).view(np.uint32)
    for i in range(count):
        want = fn.sf_add_bits(int(x[i]), int(y[i]))
        assert int(got[i]) == want, "add %08x %08x: %08x, SoftFloat %08x" % (x[i], y[i], got[i], want)


def check_mul_add(rng, count):
    a = special_bf16(rng, count)
    b = special_bf16(rng, count)
    c = special_f32(rng, count)
    a32 = fn.bf16_bits_to_f32(a)
    b32 = fn.bf16_bits_to_f32(b)
    # Cancelling addends
    product = (a32.astype(np.float64) * b32.astype(np.float64)).astype(np.float32)
    c[: count // 8] = (-product[: count // 8]).view(np.uint32)
    got = fn.fp32_mul_add(a32, b32, c.view(np.float32)).view(np.uint32)
    for i in range(count):
        want = fn.sf_mul_add_bits(int(a32.view(np.uint32)[i]), int(b32.view(np.uint32)[i]), int(c[i]))
        assert int(got[i]) == want, "mul-add %04x %04x %08x: %08x, SoftFloat %08x" % (
            a[i], b[i], c[i], got[i], want)


def check_drain(rng, count):
    x = special_f32(rng, count)
    got = fn.fp32_to_bf16_bits(x.view(np.float32))
    for i in range(count):
        want = fn.sf_to_bf16_bits(int(x[i]))
        assert int(got[i]) == want, "drain %08x: %04x, SoftFloat %04x" % (x[i], got[i], want)


def check_dma():
    """DMA rows against a byte loop written separately from the model."""
    model = fm.Model()
    rng = np.random.default_rng(3)
    src = rng.integers(0, 256, 4096, dtype=np.uint8)
    model.dram.write(0x1000, src)
    counts, ustrides, dstrides, row = (3, 2, 2), (3, 9, 20), (50, 400, 1300), 37
    model.execute(0, fm.dma_load(0x1005, 0x10, row, counts, ustrides, dstrides))
    for i3 in range(counts[2]):
        for i2 in range(counts[1]):
            for i1 in range(counts[0]):
                d = 0x1005 + i1 * dstrides[0] + i2 * dstrides[1] + i3 * dstrides[2] - 0x1000
                u = 0x10 + i1 * ustrides[0] + i2 * ustrides[1] + i3 * ustrides[2]
                flat = model.umem.data[u:u + 3].reshape(-1)
                assert bytes(flat[:row]) == bytes(src[d:d + row])
                assert not flat[row:48].any(), "tail not zero"


def check_contractions():
    for name in ("contract_os", "contract_ws", "contract_is", "contract_reduce"):
        session = cases.CASES[name](1)
        print("  %s: worst normwise error %.3g" % (name, max(session.errors)))


# Cases written for the laid-out build, which has four engines
LAID_OUT_CASES = ("vector_walk_narrow", "vector_stream_narrow")


def check_cases():
    """Every case except the slow reference layer builds without a model objection."""
    # A vector case imports the perf cases when it is built, which registers
    # more cases, so the loop runs over the cases registered before it starts
    for name, build in list(cases.CASES.items()):
        if name == "ttlayer_r32":
            continue
        if name in LAID_OUT_CASES:
            fm.BUILD_ENGINES = 4
        try:
            build(1)
        finally:
            fm.BUILD_ENGINES = fm.NUM_ENGINES


def refused(build):
    try:
        build()
    except fm.CaseError:
        return True
    return False


def check_small_build():
    """A four-engine build refuses words that alias and contractions of more lanes."""
    fm.BUILD_ENGINES = 4
    try:
        for name, wanted in (("contract_os", True), ("vector_ops", False),
                             ("vector_order", False), ("contract_narrow", False)):
            if refused(lambda: cases.CASES[name](1).model.check_build()) != wanted:
                raise AssertionError("%s in a four-engine build" % name)
        model = fm.Model()
        model.umem.words(np.array([0x0010, 0x0011, 0x2011]))
        if not refused(model.check_build):
            raise AssertionError("words 8,192 apart do not meet")
    finally:
        fm.BUILD_ENGINES = fm.NUM_ENGINES


def check_slow_path():
    """One contraction recomputed lane by lane through SoftFloat."""
    session = cases.CASES["contract_reduce"](2)
    fast = session.model.acc.copy()
    original = fn.fp32_mul_add
    fn.fp32_mul_add = slow_mul_add
    try:
        again = cases.CASES["contract_reduce"](2)
    finally:
        fn.fp32_mul_add = original
    known = ~again.model.acc_unknown
    assert np.array_equal(fast.view(np.uint32)[known], again.model.acc.view(np.uint32)[known])


def slow_mul_add(a, b, c):
    a, b, c = np.broadcast_arrays(np.asarray(a, np.float32), np.asarray(b, np.float32),
                                  np.asarray(c, np.float32))
    out = np.empty(a.shape, np.uint32)
    for index in np.ndindex(a.shape):
        out[index] = fn.sf_mul_add_bits(int(a[index].view(np.uint32)), int(b[index].view(np.uint32)),
                                        int(c[index].view(np.uint32)))
    return out.view(np.float32)


def check_int8(rng, count):
    x = special_f32(rng, count)
    x[: count // 4] = (rng.integers(-300, 300, count // 4) / 2.0).astype(np.float32).view(np.uint32)
    for lowest in (-128, -127):
        got = fn.f32_to_int8(x, lowest)
        for i in range(count):
            want = fn.sf_to_int8(int(x[i]), lowest)
            assert int(got[i]) == want, "INT8 %08x: %d, SoftFloat %d" % (x[i], got[i], want)


# Vector unit against float64 NumPy. Add, subtract, multiply, divide and square root
# computed in float64 and rounded once to FP32 are correctly rounded, because float64
# carries more than 2 * 24 + 2 bits, so those results must match bit for bit. Fused
# results and the optimizers are held to a normwise error.

VECTOR_BASE = 0x0100


def vector_model(tensors, params=None):
    """A model whose unified memory holds the given (base, format, rows x cols bits)."""
    model = fm.Model()
    for base, fmt, bits in tensors:
        dtype = vector_cases.ELEMENT_DTYPE[fmt]
        rows, cols = bits.shape
        row_words = fv.ceil_div(cols * fv.ELEMENT_BYTES[fmt], 16)
        for r in range(rows):
            data = np.zeros(row_words * 16, np.uint8)
            raw = np.ascontiguousarray(bits[r].astype(dtype)).view(np.uint8)
            data[:len(raw)] = raw
            for w in range(row_words):
                model.umem.write_word(base + r * row_words + w, data[16 * w:16 * w + 16])
    if params is not None:
        model.execute(0, fm.param(params))
    return model


def float64_of(fmt, bits):
    if fmt == fm.FMT_FP32:
        return bits.astype(np.uint32).view(np.float32).astype(np.float64)
    if fmt == fm.FMT_BF16:
        return fn.bf16_bits_to_f32(bits).astype(np.float64)
    return bits.astype(np.float64)


def round_to(fmt, values):
    """float64 results rounded once to the output format, NaN canonical."""
    single = values.astype(np.float32)
    if fmt == fm.FMT_FP32:
        return fn.canonical(single).view(np.uint32)
    if fmt == fm.FMT_BF16:
        out = single.astype(ml_dtypes.bfloat16).view(np.uint16).copy()
        out[np.isnan(single)] = 0x7FC0
        return out
    clipped = np.clip(np.nan_to_num(single.astype(np.float64), nan=0.0), -128, 127)
    return np.rint(clipped).astype(np.int8)


def run_vector(op, rows, cols, formats, inputs, params=None, p=0):
    """Inputs packed from VECTOR_BASE, outputs after them. Returns output bits by name."""
    tensors, operands, address = [], {}, VECTOR_BASE
    for name, bits in inputs.items():
        fmt = formats[name]
        tensors.append((address, fmt, bits))
        row_words = fv.ceil_div(bits.shape[1] * fv.ELEMENT_BYTES[fmt], 16)
        operands[name] = (address, row_words, fmt)
        address += rows * row_words + 4
    outputs = {}
    for name in fv.OPS[op][2]:
        elements = fv.ceil_div(cols, 32) if fv.is_scale(op, name) else cols
        row_words = fv.ceil_div(elements * fv.ELEMENT_BYTES[formats[name]], 16)
        operands[name] = (address, row_words, formats[name])
        outputs[name] = vector_cases.Tensor(address, row_words, rows, elements, formats[name])
        address += rows * row_words + 4
    model = vector_model(tensors, params)
    words = fv.vector(op, rows, cols, p, **operands)
    assert model.illegal(fm.OP_VECTOR, words) == 0
    model.execute(1, words)
    return {name: t.read(model) for name, t in outputs.items()}


def finite_bits(rng, fmt, shape, scale=1.0):
    return vector_cases.random_values(rng, fmt, shape, scale, special=0.0)


def check_vector_rounded(rng):
    rows, cols = 3, 45
    exact = {
        fv.ADD: lambda x, y: x + y, fv.SUB: lambda x, y: x - y, fv.MUL: lambda x, y: x * y,
        fv.DIV: lambda x, y: x / y, fv.MIN: np.minimum, fv.MAX: np.maximum,
    }
    for in_fmt in (fm.FMT_BF16, fm.FMT_FP32, fm.FMT_INT8):
        for out_fmt in (fm.FMT_BF16, fm.FMT_FP32, fm.FMT_INT8):
            formats = dict(x=in_fmt, y=in_fmt, z=out_fmt)
            scale = 30.0 if out_fmt == fm.FMT_INT8 else 1.0
            x = finite_bits(rng, in_fmt, (rows, cols), scale)
            y = finite_bits(rng, in_fmt, (rows, cols), scale)
            xf, yf = float64_of(in_fmt, x), float64_of(in_fmt, y)
            for op, function in exact.items():
                # Through FP32 first, as the unit computes in FP32
                want = round_to(out_fmt, round_to(fm.FMT_FP32, function(xf, yf)).view(np.float32)
                                .astype(np.float64))
                got = run_vector(op, rows, cols, formats, dict(x=x, y=y))["z"]
                assert np.array_equal(got, want), "%s %d to %d" % (fv.OPS[op][0], in_fmt, out_fmt)
            magnitude = np.abs(xf)
            want = round_to(out_fmt, round_to(fm.FMT_FP32, np.sqrt(magnitude)).view(np.float32)
                            .astype(np.float64))
            got = run_vector(fv.SQRT, rows, cols, dict(x=fm.FMT_FP32, z=out_fmt),
                             dict(x=round_to(fm.FMT_FP32, magnitude)))["z"]
            assert np.array_equal(got, want), "SQRT to %d" % out_fmt
            factor = np.float32(rng.standard_normal())
            params = [int(np.array([factor]).view(np.uint32)[0])] * 15
            want = round_to(out_fmt, round_to(fm.FMT_FP32, float(factor) * xf).view(np.float32)
                            .astype(np.float64))
            got = run_vector(fv.SCALE, rows, cols, dict(x=in_fmt, z=out_fmt), dict(x=x),
                             params, p=4)["z"]
            assert np.array_equal(got, want), "SCALE %d to %d" % (in_fmt, out_fmt)


def normwise(got, want):
    return np.linalg.norm(got - want) / max(np.linalg.norm(want), 1e-300)


def check_vector_fused(rng):
    rows, cols = 4, 70
    formats = dict(x=fm.FMT_FP32, y=fm.FMT_FP32, u=fm.FMT_FP32, z=fm.FMT_FP32)
    x, y, u = (finite_bits(rng, fm.FMT_FP32, (rows, cols)) for _ in range(3))
    xf, yf, uf = (float64_of(fm.FMT_FP32, b) for b in (x, y, u))
    got = float64_of(fm.FMT_FP32, run_vector(fv.FMA, rows, cols, formats, dict(x=x, y=y, u=u))["z"])
    error = normwise(got, xf * yf + uf)
    assert error <= 2.0 ** -23, "FMA normwise error %.3g" % error
    factor = np.float32(-1.75)
    params = [int(np.array([factor]).view(np.uint32)[0])] * 15
    got = float64_of(fm.FMT_FP32, run_vector(fv.AXPY, rows, cols, formats, dict(x=x, y=y),
                                             params)["z"])
    error = normwise(got, float(factor) * xf + yf)
    assert error <= 2.0 ** -23, "AXPY normwise error %.3g" % error
    return error


def check_vector_quant(rng):
    """QUANT and DEQUANT against the group rules, worked out with float64."""
    rows, cols = 6, 100
    x = finite_bits(rng, fm.FMT_FP32, (rows, cols))
    values = x.view(np.float32)
    values[1, 0:32] = 0.0
    values[1, 5] = -0.0
    values[2, 32:64] *= np.float32(2.0 ** -125)
    values[2, 96:100] = np.float32(2.0 ** -149)
    values[3, 64:96] = np.nan
    values[4, 0] = np.inf
    values[5, 0:32] = np.arange(32) - 16.5
    values[5, 0] = 127.0
    out = run_vector(fv.QUANT, rows, cols, dict(x=fm.FMT_FP32, z=fm.FMT_INT8, z2=fm.FMT_FP32),
                     dict(x=x))
    codes, scales = out["z"].astype(np.float64), float64_of(fm.FMT_FP32, out["z2"])
    xf = values.astype(np.float64)
    for r in range(rows):
        for g in range(4):
            part = xf[r, 32 * g:32 * g + 32]
            part_codes = codes[r, 32 * g:32 * g + 32]
            scale = scales[r, g]
            if np.isnan(part).any():
                assert np.isnan(scale) and not part_codes.any(), "NaN group"
            elif not np.abs(part).max():
                assert scale == 0 and not part_codes.any(), "zero group"
            elif np.isinf(part).any():
                assert np.isinf(scale) and not part_codes.any(), "infinite group"
            else:
                amax = np.abs(part).max()
                assert scale == float(np.float32(amax / 127)), "scale of row %d group %d" % (r, g)
                assert np.abs(part_codes).max() == 127, "largest code of row %d group %d" % (r, g)
                assert np.all(np.abs(part_codes - part * 127 / amax) <= 0.5 + 1e-5), \
                    "codes of row %d group %d" % (r, g)
    # Ties of the code rounding go to even
    assert list(codes[5, 1:5]) == [-16, -14, -14, -12] and codes[5, 0] == 127
    back = run_vector(fv.DEQUANT, rows, cols, dict(x=fm.FMT_INT8, y=fm.FMT_FP32, z=fm.FMT_FP32),
                      dict(x=out["z"], y=out["z2"]))["z"]
    finite = np.isfinite(scales)
    worst = 0.0
    for r in range(rows):
        for g in range(4):
            if finite[r, g] and scales[r, g] > 0:
                part = xf[r, 32 * g:32 * g + 32]
                got = float64_of(fm.FMT_FP32, back[r, 32 * g:32 * g + 32])
                worst = max(worst, np.abs(got - part).max() / scales[r, g])
    assert worst <= 0.5 + 1e-5, "DEQUANT round trip off by %.3g scales" % worst


def check_vector_optimizers(rng):
    """Three SGD and three AdamW steps against float64 updates of the same inputs."""
    rows, cols = 4, 64
    rate, decay, momentum = 0.05, 0.01, 0.9
    beta1, beta2, epsilon = 0.9, 0.999, 1e-8
    errors = []
    for fmt in (fm.FMT_FP32, fm.FMT_BF16):
        formats = {n: fmt for n in fv.OPERANDS}
        w = finite_bits(rng, fmt, (rows, cols))
        m = np.zeros((rows, cols), dtype=w.dtype)
        w64, m64 = float64_of(fmt, w), np.zeros((rows, cols))
        for step in range(3):
            g = finite_bits(rng, fmt, (rows, cols), 0.1)
            g64 = float64_of(fmt, g)
            params = fv.sgd_scalars(rate, decay, momentum) + [0] * 12
            out = run_vector(fv.SGD, rows, cols, formats, dict(x=w, y=g, u=m), params)
            w, m = out["z"], out["z2"]
            m64 = momentum * m64 + decay * w64 + g64
            w64 = w64 - rate * m64
        errors.append(("SGD", fmt, normwise(float64_of(fmt, w), w64)))

        w = finite_bits(rng, fmt, (rows, cols))
        m = np.zeros((rows, cols), dtype=w.dtype)
        v = np.zeros((rows, cols), dtype=w.dtype)
        w64, m64, v64 = float64_of(fmt, w), np.zeros((rows, cols)), np.zeros((rows, cols))
        for step in range(1, 4):
            g = finite_bits(rng, fmt, (rows, cols), 0.1)
            g64 = float64_of(fmt, g)
            params = fv.adamw_scalars(1e-3, decay, beta1, beta2, epsilon, step) + [0] * 8
            out = run_vector(fv.ADAMW, rows, cols, formats, dict(x=w, y=g, u=m, v=v), params)
            w, m, v = out["z"], out["z2"], out["z3"]
            m64 = beta1 * m64 + (1 - beta1) * g64
            v64 = beta2 * v64 + (1 - beta2) * g64 * g64
            m_hat = m64 / (1 - beta1 ** step)
            v_hat = v64 / (1 - beta2 ** step)
            w64 = (1 - 1e-3 * decay) * w64 - 1e-3 * m_hat / (np.sqrt(v_hat) + epsilon)
        errors.append(("AdamW", fmt, normwise(float64_of(fmt, w), w64)))
    for name, fmt, error in errors:
        # BF16 weights round every step, FP32 ones keep the float64 path to a few ulps
        bound = 2.0 ** -7 if fmt == fm.FMT_BF16 else 2.0 ** -20
        assert error <= bound, "%s format %d normwise error %.3g" % (name, fmt, error)
        print("  %s %s: normwise error %.3g" % (name, "BF16" if fmt == fm.FMT_BF16 else "FP32",
                                                 error))


def check_vector_decode():
    """Illegal codes in the specified order, and the in-place exception."""
    model = fm.Model()
    t = dict(x=(0x100, 4, fm.FMT_FP32), y=(0x200, 4, fm.FMT_FP32), z=(0x300, 4, fm.FMT_FP32))
    cases_and_codes = [
        (fv.vector(15, 0, 0), fm.ERR_ILLEGAL_FIELD),
        (fv.vector(fv.ADD, 0, 16, x=(0x100, 4, 3), y=t["y"], z=t["z"]), fm.ERR_ILLEGAL_FORMAT),
        (fv.vector(fv.ADD, 0, 16, **t), fm.ERR_ILLEGAL_FIELD),
        (fv.vector(fv.SCALE, 2, 16, 15, x=t["x"], z=t["z"]), fm.ERR_ILLEGAL_FIELD),
        (fv.vector(fv.SCALE, 2, 16, 14, x=t["x"], z=t["z"]), 0),
        (fv.vector(fv.ADD, 2, 16, x=t["x"], y=t["y"], z=(0x300, 3, fm.FMT_FP32)),
         fm.ERR_ILLEGAL_FIELD),
        (fv.vector(fv.ADD, 1, 16, x=t["x"], y=t["y"], z=(0x300, 0, fm.FMT_FP32)), 0),
        (fv.vector(fv.ADD, 2, 16, x=(0xFFF9, 4, fm.FMT_FP32), y=t["y"], z=t["z"]),
         fm.ERR_ILLEGAL_FIELD),
        (fv.vector(fv.ADD, 2, 16, x=(0xFFF9, 4, fm.FMT_FP32), y=(0x100, 4, 3), z=t["z"]),
         fm.ERR_ILLEGAL_FORMAT),
        (fv.vector(fv.ADD, 2, 16, x=t["x"], y=t["y"], z=t["x"]), 0),
        (fv.vector(fv.ADD, 2, 16, x=t["x"], y=t["y"], z=(0x101, 4, fm.FMT_FP32)),
         fm.ERR_REGION_OVERLAP),
        (fv.vector(fv.ADD, 2, 16, x=t["x"], y=t["y"], z=(0x100, 5, fm.FMT_FP32)),
         fm.ERR_REGION_OVERLAP),
        (fv.vector(fv.COPY, 2, 16, x=t["x"], z=(0x100, 2, fm.FMT_BF16)), fm.ERR_REGION_OVERLAP),
        (fv.vector(fv.SGD, 2, 16, x=t["x"], y=t["y"], u=(0x400, 4, 1), z=t["z"],
                   z2=(0x304, 4, fm.FMT_FP32)), fm.ERR_REGION_OVERLAP),
        (fv.vector(fv.SGD, 2, 16, x=t["x"], y=t["y"], u=(0x400, 4, fm.FMT_INT8), z=t["z"],
                   z2=(0x304, 4, fm.FMT_FP32)), fm.ERR_ILLEGAL_FORMAT),
        (fv.vector(fv.QUANT, 2, 16, x=t["x"], z=(0x300, 1, fm.FMT_INT8),
                   z2=(0x310, 1, fm.FMT_FP32)), 0),
        (fv.vector(fv.QUANT, 2, 16, x=t["x"], z=(0x300, 1, fm.FMT_INT8),
                   z2=(0x310, 1, fm.FMT_BF16)), fm.ERR_ILLEGAL_FORMAT),
        (fv.vector(fv.DEQUANT, 2, 16, x=(0x300, 1, fm.FMT_INT8), y=(0x310, 0, fm.FMT_FP32),
                   z=(0x400, 4, fm.FMT_FP32)), 0),
    ]
    for number, (words, code) in enumerate(cases_and_codes):
        got = model.illegal(fm.OP_VECTOR, words)
        assert got == code, "decode case %d: code %d, expected %d" % (number, got, code)
    vec = fv.Vector(fv.vector(fv.ADAMW, 48, 512, **{n: (0, 128, fm.FMT_FP32)
                                                      for n in fv.OPERANDS}), model.resolve)
    assert vec.accesses() == 48 * 16 * 7
    vec = fv.Vector(fv.vector(fv.QUANT, 64, 1024, x=(0, 128, fm.FMT_BF16),
                              z=(0, 64, fm.FMT_INT8), z2=(0, 8, fm.FMT_FP32)), model.resolve)
    assert vec.accesses() == 64 * 32 * 2 + 64 * 8

# Engine tiling: routes, lane reductions, PAIR, drain segments and their legality


def check_routes():
    """Band and grid against the worked examples and a bit-by-bit rebuild of q(o)."""
    lanes = np.arange(fm.LANES)
    grid = fm.route_map(fm.GRID, 0, 2, 0, skip_log2=3)
    r, c, i = lanes // 32, (lanes // 4) % 8, lanes % 4
    assert np.array_equal(grid, 4 * r + i)
    grid = fm.route_map(fm.GRID, 0x60, 2, 0, skip_log2=3)
    assert np.array_equal(grid, 0x60 | (4 * r + i))
    band = fm.route_map(fm.BAND, 0x14, 2, 0, skip_log2=3)
    assert np.array_equal(band, (lanes & 0x63) | 0x14)
    # L + S = 7 leaves only the offset in the grid and only the low bits in the band
    for pattern in (fm.BAND, fm.GRID):
        got = fm.route_map(pattern, 0x55, 3, 0, skip_log2=4)
        assert np.array_equal(got, (0x55 & 0x78) | (lanes & 7))
    # S = 0 is identity for both
    for pattern in (fm.BAND, fm.GRID):
        assert np.array_equal(fm.route_map(pattern, 0x3A, 5, 0, skip_log2=0), lanes)
    for group in range(8):
        for skip in range(8 - group):
            for offset in (0, 0x2D, 0x7F):
                want_band, want_grid = [], []
                for o in range(fm.LANES):
                    bits_o = [(o >> k) & 1 for k in range(7)]
                    bits_off = [(offset >> k) & 1 for k in range(7)]
                    band_bits = [bits_off[k] if group <= k < group + skip else bits_o[k]
                                 for k in range(7)]
                    grid_bits = [bits_off[k] if k >= 7 - skip
                                 else bits_o[k + skip] if k >= group else bits_o[k]
                                 for k in range(7)]
                    want_band.append(sum(b << k for k, b in enumerate(band_bits)))
                    want_grid.append(sum(b << k for k, b in enumerate(grid_bits)))
                got = fm.route_map(fm.BAND, offset, group, 0, skip_log2=skip)
                assert list(got) == want_band, (group, skip, offset)
                got = fm.route_map(fm.GRID, offset, group, 0, skip_log2=skip)
                assert list(got) == want_grid, (group, skip, offset)
    # Transpose follows the route: a 16 x 8 block seen transposed holds row m, element k
    # at lane 16 k + m, so grid output 32 r + 4 c + i (m = 4 r + i, k = 0) is held lane 8 m
    held = fm.route_map(fm.GRID, 0, 2, 4, skip_log2=3)
    assert np.array_equal(held, 8 * (4 * r + i))


def slow_reduce(values, present, g, p):
    """Group sums lane by lane: members in order of r, folded highest bit first."""
    outputs = fm.LANES >> g
    got, got_present = np.zeros(outputs, np.float32), np.zeros(outputs, bool)
    for out in range(outputs):
        h, low = out >> p, out & ((1 << p) - 1)
        members = [(h << (p + g)) | (r << p) | low for r in range(1 << g)]
        terms = [(values[x], present[x]) for x in members]
        while len(terms) > 1:
            half = len(terms) // 2
            folded = []
            for (x, px), (y, py) in zip(terms[:half], terms[half:]):
                if px and py:
                    sum_bits = fn.sf_add_bits(int(np.float32(x).view(np.uint32)),
                                              int(np.float32(y).view(np.uint32)))
                    folded.append((np.uint32(sum_bits).view(np.float32), True))
                else:
                    folded.append((x if px else y, px or py))
            terms = folded
        got[out], got_present[out] = terms[0]
    return got, got_present


def check_reduction(rng):
    """Every (g, p) against a lane-by-lane fold, and the worked g = 2 order."""
    x = np.zeros(fm.LANES, np.float32)
    x[0:4] = [1.0, -1.0, 2.0 ** -24, 2.0 ** -24]
    out, _ = fm.reduce_lanes(x, np.ones(fm.LANES, bool), 2, 0)
    # (x0 + x2) + (x1 + x3) rounds 1 + 2^-24 to 1, where (x0 + x1) + (x2 + x3) gives 2^-23
    assert out[0] == np.float32(2.0 ** -24), out[0]
    out, _ = fm.reduce_lanes(np.arange(fm.LANES, dtype=np.float32), np.ones(fm.LANES, bool), 1, 6)
    assert np.array_equal(out, np.arange(64) * 2 + 64)
    for g in range(1, 8):
        for p in sorted({0, 2, 7 - g}):
            if p + g > 7:
                continue
            values = special_f32(rng, fm.LANES).view(np.float32)
            present = rng.random(fm.LANES) < 0.8
            got, got_present = fm.reduce_lanes(values, present, g, p)
            want, want_present = slow_reduce(values, present, g, p)
            assert np.array_equal(got_present, want_present), (g, p)
            assert np.array_equal(got.view(np.uint32)[got_present],
                                  want.view(np.uint32)[want_present]), (g, p)
    # The engine groups of earlier revisions are p = 2
    values = special_f32(rng, fm.LANES).view(np.float32)
    for g in range(6):
        got, _ = fm.reduce_lanes(values, np.ones(fm.LANES, bool), g, 2)
        groups = values.reshape(fm.NUM_ENGINES >> g, 1 << g, 4)
        while groups.shape[1] > 1:
            half = groups.shape[1] // 2
            groups = fn.fp32_add(groups[:, :half], groups[:, half:])
        assert np.array_equal(got.view(np.uint32), groups.reshape(-1).view(np.uint32))


def segment_model(mode, g, segments_log2, out_lanes, lane_offset, pitch, fp32):
    model = fm.Model()
    words = fm.contract(mode=mode, drain=1, drain_fmt=fm.FMT_FP32 if fp32 else fm.FMT_BF16,
                        reduce_lanes=g, reduce_pos=0, segments_log2=segments_log2,
                        out_lanes=out_lanes, lane_offset=lane_offset, drain_addr=0x100,
                        drain_pitch=pitch)
    return model, fm.Contract(words)


def check_segments():
    """An update writes lane 8 lane_offset + s W + x, and segment s drains at s spacings."""
    for mode, spacing_unit in ((fm.MODE_OS, 4), (fm.MODE_WS, 1), (fm.MODE_IS, 1)):
        # g = 1, G = 2: W = 16, out 8 lanes a segment, BF16 one word each
        model, c = segment_model(mode, 1, 2, 8, 1, 5, False)
        step = dict(out=8, lane_off=1, acc_first=True, acc_last=True)
        vector = np.arange(64, dtype=np.float32) + 1
        model.acc_unknown[3] = False
        model.acc[3] = -1.0
        model.update(0, c, step, 3, 0x100, vector, np.ones(64, bool), {"updates": 0})
        want = np.full(fm.LANES, -1.0, np.float32)
        for s in range(4):
            want[8 + 16 * s:8 + 16 * s + 8] = vector[16 * s:16 * s + 8]
        assert np.array_equal(model.acc[3], want)
        for s in range(4):
            address = 0x100 + s * 5 * spacing_unit
            bits = model.umem.data[address].view(np.uint16)
            assert np.array_equal(fn.bf16_bits_to_f32(bits), vector[16 * s:16 * s + 8]), (mode, s)
    # FP32 with G = 3 and g = 0: W = 16, out 4, one word a segment
    model, c = segment_model(fm.MODE_WS, 0, 3, 4, 0, 2, True)
    vector = np.arange(128, dtype=np.float32)
    model.update(0, c, dict(out=4, lane_off=0, acc_first=True, acc_last=True), 0, 0x100,
                 vector, np.ones(128, bool), {"updates": 0})
    for s in range(8):
        drained = model.umem.data[0x100 + 2 * s].view(np.float32)
        assert np.array_equal(drained, vector[16 * s:16 * s + 4])


def check_pair():
    """PAIR on an overwritten row equals ACC_REDUCE on level 0, which adds the same two updates."""
    rng = np.random.default_rng(9)
    for mode in (fm.MODE_WS, fm.MODE_IS):
        data = fn.bf16_from_float(rng.uniform(-2, 2, 64 * 8))
        sums = []
        for pair in (0, 1):
            model = fm.Model()
            model.umem.data[0:64] = data.view(np.uint8).reshape(64, 16)
            model.umem.unknown[0:64] = False
            region_in = fm.umem_region(0, 64)
            region_out = fm.umem_region(0x200, 64)
            model.execute(0, fm.loop(0, 4, b_inc=16 if mode == fm.MODE_WS else 0,
                                     a_inc=16 if mode == fm.MODE_IS else 0, pe_inc=1))
            model.execute(1, fm.contract(mode=mode, preload=1, a_rows_log2=0, b_rows_log2=0,
                                         a_rows=1, a_cols=128, b_rows=1, b_cols=128,
                                         r0=region_in, w0=fm.acc_region(0, 1)))
            model.execute(2, fm.loop(0, 2, acc_reduce=1 - pair, a_inc=16, b_inc=16))
            model.execute(3, fm.contract(mode=mode, drain=1, drain_fmt=fm.FMT_FP32, a_rows=1,
                                         a_cols=128, b_rows=1, b_cols=128, a_addr=16, b_addr=16,
                                         reduce_lanes=1, reduce_pos=6, pair=pair, out_lanes=64,
                                         drain_addr=0x200, r0=region_in,
                                         w0=fm.acc_region(0, 1), w1=region_out))
            assert model.reg["ERR_CODE"] == 0
            assert model.contract_log[-1]["updates"] == 2 - pair
            sums.append(model.umem.data[0x200:0x210].copy())
        assert np.array_equal(sums[0], sums[1]), mode


def check_tiling_legality():
    """Each new illegal-command rule on its own, beside the legal command it breaks."""
    base = dict(mode=fm.MODE_WS, drain=1, a_rows=1, a_cols=8, b_rows=1, b_cols=8,
                out_lanes=8, drain_pitch=1, r0=fm.umem_region(0, 32), w0=fm.acc_region(0, 1),
                w1=fm.umem_region(0x100, 16))
    pair_levels = [fm.loop(0, 2)]
    legal = [
        dict(a_pattern=fm.BAND, a_group=3, a_skip=4),
        dict(b_pattern=fm.GRID, b_group=4, b_skip=3),
        dict(reduce_lanes=7, reduce_pos=0, out_lanes=1),
        dict(reduce_lanes=3, reduce_pos=4),
        dict(reduce_lanes=5, reduce_pos=2, out_lanes=4),
        dict(reduce=5, reduce_pos=6, out_lanes=4),
        dict(segments_log2=3, out_lanes=16, drain_pitch=2),
        dict(segments_log2=3, out_lanes=8, drain_fmt=fm.FMT_FP32, drain_pitch=2, lane_offset=0),
        dict(segments_log2=1, out_lanes=8, lane_offset=7),
        dict(segments_log2=2, out_lanes=8, drain_pitch=0x5555),
        dict(pair=1, reduce_lanes=1, reduce_pos=6, levels=pair_levels),
    ]
    illegal = [
        ("A pattern 6", dict(a_pattern=6)),
        ("B pattern 7", dict(b_pattern=7)),
        ("band L + S above 7", dict(a_pattern=fm.BAND, a_group=3, a_skip=5)),
        ("grid L + S above 7", dict(b_pattern=fm.GRID, b_group=7, b_skip=1)),
        ("both reduction fields", dict(reduce=1, reduce_lanes=1, reduce_pos=6)),
        ("p + g above 7", dict(reduce_lanes=7, reduce_pos=2, out_lanes=1)),
        ("p not 0, 2 or 7 - g", dict(reduce_lanes=2, reduce_pos=3)),
        ("output lanes above W", dict(segments_log2=2, out_lanes=40)),
        ("output lanes 0", dict(out_lanes=0)),
        ("last segment past the row", dict(segments_log2=1, out_lanes=8, lane_offset=8)),
        ("segment not whole BF16 words", dict(segments_log2=1, out_lanes=4, drain_pitch=1)),
        ("segment not whole FP32 words", dict(segments_log2=1, out_lanes=6,
                                              drain_fmt=fm.FMT_FP32, drain_pitch=2)),
        ("segment width not whole words", dict(segments_log2=4, reduce_lanes=1,
                                               reduce_pos=0, out_lanes=4, drain_pitch=4)),
        ("segments overlap", dict(segments_log2=1, out_lanes=16, drain_pitch=1)),
        ("segments wrap onto each other", dict(segments_log2=2, out_lanes=8,
                                               drain_pitch=0x5556)),
        ("PAIR without a reduction", dict(pair=1, levels=pair_levels)),
        ("PAIR with trip 3", dict(pair=1, reduce_lanes=1, reduce_pos=6, levels=[fm.loop(0, 3)])),
        ("PAIR with ACC_REDUCE", dict(pair=1, reduce_lanes=1, reduce_pos=6,
                                      levels=[fm.loop(0, 2, acc_reduce=1)])),
        ("PAIR with PE_REDUCE", dict(pair=1, reduce_lanes=1, reduce_pos=6,
                                     levels=[fm.loop(0, 2, pe_reduce=1)])),
        ("PAIR with a row increment", dict(pair=1, reduce_lanes=1, reduce_pos=6,
                                           levels=[fm.loop(0, 2, row_inc=1)])),
        ("PAIR with a lane-offset increment", dict(pair=1, reduce_lanes=1, reduce_pos=6,
                                                   levels=[fm.loop(0, 2, lane_off_inc=1)])),
        ("PAIR with a drain increment", dict(pair=1, reduce_lanes=1, reduce_pos=6,
                                             levels=[fm.loop(0, 2, drain_inc=1)])),
        ("PAIR with an output tail", dict(pair=1, reduce_lanes=1, reduce_pos=6,
                                          levels=[fm.loop(0, 2, out_tail=1)])),
    ]

    def code(extra):
        extra = dict(extra)
        model = fm.Model()
        for level in extra.pop("levels", [fm.loop(0, 1)]):
            model.execute(0, level)
        fields = dict(base)
        fields.update(extra)
        return model.illegal(fm.OP_CONTRACT, fm.contract(**fields))

    for extra in legal:
        assert code(extra) == 0, extra
    for title, extra in illegal:
        assert code(extra) == fm.ERR_ILLEGAL_FIELD, title


def main():
    rng = np.random.default_rng(1)
    steps = [
        ("FP32 add against SoftFloat", lambda: check_add(rng, 20000)),
        ("BF16 multiply-add against SoftFloat", lambda: check_mul_add(rng, 20000)),
        ("BF16 drain against SoftFloat", lambda: check_drain(rng, 20000)),
        ("INT8 conversion against SoftFloat", lambda: check_int8(rng, 20000)),
        ("DMA rows and zero tails", check_dma),
        ("VECTOR decode and port-bound counts", check_vector_decode),
        ("vector operations against float64, correctly rounded ones bit for bit",
         lambda: check_vector_rounded(rng)),
        ("fused vector operations against float64", lambda: check_vector_fused(rng)),
        ("QUANT and DEQUANT against the group rules", lambda: check_vector_quant(rng)),
        ("SGD and AdamW steps against float64", lambda: check_vector_optimizers(rng)),
        ("contractions against float64 within K * 2^-24", check_contractions),
        ("vectorized multiply-add against SoftFloat in a contraction", check_slow_path),
        ("band and grid routes bit by bit", check_routes),
        ("lane reductions at every (g, p) against a lane-by-lane fold",
         lambda: check_reduction(rng)),
        ("drain segments of an update", check_segments),
        ("PAIR against ACC_REDUCE on the same two updates", check_pair),
        ("every tiling legality rule", check_tiling_legality),
        ("every fast case builds", check_cases),
        ("four-engine cases that alias or need more lanes refused", check_small_build),
    ]
    for title, step in steps:
        step()
        print("PASS %s" % title)
    print("model self-test passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
