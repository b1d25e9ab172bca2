"""BF16 and FP32 arithmetic of the contraction path, vectorized over lanes."""

import ml_dtypes
import numpy as np
import softfloatpy as sf

# NaN and overflow are results here, not faults
np.seterr(all="ignore")

F32_NAN = np.uint32(0x7FC00000)
BF16_NAN = np.uint16(0x7FC0)


def bf16_bits_to_f32(bits):
    """Exact BF16 to FP32, as float32 values."""
    return (np.asarray(bits, dtype=np.uint32) << 16).view(np.float32)


def f32_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def canonical(values):
    """Every NaN becomes 0x7FC00000."""
    values = np.asarray(values, dtype=np.float32).copy()
    bits = values.view(np.uint32)
    bits[np.isnan(values)] = F32_NAN
    return values


def fp32_add(x, y):
    """RN-even FP32 add with the canonical NaN."""
    with np.errstate(all="ignore"):
        return canonical(np.add(np.float32(x), np.float32(y), dtype=np.float32))


def fp32_mul_add(a, b, c):
    """RN(c + a * b) with one rounding, a and b holding BF16 values.

    The product of two BF16 values is exact in float64. The sum is formed in
    float64 with round-to-odd and then rounded to FP32, which gives the single
    rounding because float64 carries more than 2 * 24 + 2 bits.
    """
    a = np.asarray(a, dtype=np.float32).astype(np.float64)
    b = np.asarray(b, dtype=np.float32).astype(np.float64)
    c = np.asarray(c, dtype=np.float32).astype(np.float64)
    with np.errstate(all="ignore"):
        product = a * b
        total = product + c
        virtual = total - product
        error = (product - (total - virtual)) + (c - virtual)
        finite = np.isfinite(total) & np.isfinite(error)
        bits = total.view(np.uint64)
        even = (bits & np.uint64(1)) == 0
        bump = finite & (error != 0) & even
        toward = np.where(error > 0, np.inf, -np.inf)
        odd = np.where(bump, np.nextafter(total, toward), total)
        return canonical(odd.astype(np.float32))


def fp32_to_bf16_bits(values):
    """RN-even drain to BF16 bits, NaN to 0x7FC0."""
    values = np.asarray(values, dtype=np.float32)
    bits = values.view(np.uint32).astype(np.uint64)
    rounded = (bits + np.uint64(0x7FFF) + ((bits >> np.uint64(16)) & np.uint64(1))) >> np.uint64(16)
    out = rounded.astype(np.uint16)
    out[np.isnan(values)] = BF16_NAN
    return out


def bf16_from_float(values):
    """Host-side helper for test data: nearest BF16 bits of float values."""
    return np.asarray(values, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)


# Scalar reference through SoftFloat, used by the self-test and the slow path


def _sf(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def _bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def _canon_bits(bits):
    if (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF):
        return 0x7FC00000
    return bits


def sf_add_bits(x_bits, y_bits):
    return _canon_bits(_bits(sf.f32_add(_sf(x_bits), _sf(y_bits))))


def sf_mul_add_bits(a_bits, b_bits, c_bits):
    return _canon_bits(_bits(sf.f32_mul_add(_sf(a_bits), _sf(b_bits), _sf(c_bits))))


def sf_mul_bits(a_bits, b_bits):
    return _canon_bits(_bits(sf.f32_mul(_sf(a_bits), _sf(b_bits))))


def sf_to_bf16_bits(x_bits):
    value = sf.f32_to_bf16(_sf(x_bits))
    bits = int.from_bytes(value.to_bytes(), "big")
    if (bits & 0x7F80) == 0x7F80 and (bits & 0x7F):
        return 0x7FC0
    return bits


# Vector unit arithmetic. Every rounding goes through SoftFloat, element by element,
# on FP32 bit patterns, and every NaN result becomes 0x7FC00000.


def sf_apply(function, *operands):
    """function over FP32 bit arrays (broadcast), as canonical FP32 bits."""
    arrays = np.broadcast_arrays(*[np.asarray(x, dtype=np.uint32) for x in operands])
    shape = arrays[0].shape
    flat = [a.reshape(-1).tolist() for a in arrays]
    out = [_canon_bits(_bits(function(*[_sf(v) for v in values]))) for values in zip(*flat)]
    return np.array(out, dtype=np.uint32).reshape(shape)


def canonical_bits(bits):
    bits = np.asarray(bits, dtype=np.uint32).copy()
    bits[np.isnan(bits.view(np.float32))] = F32_NAN
    return bits


def f32_to_int8(bits, lowest=-128):
    """Nearest integer, ties to even, saturated to lowest..127, NaN as 0."""
    values = np.asarray(bits, dtype=np.uint32).view(np.float32).astype(np.float64)
    nan = np.isnan(values)
    clipped = np.clip(np.where(nan, 0.0, values), -1e6, 1e6)
    return np.where(nan, 0, np.clip(np.rint(clipped), lowest, 127)).astype(np.int8)


def sf_to_int8(bits, lowest=-128):
    """The same conversion through SoftFloat, for the self-test."""
    if (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF):
        return 0
    value = sf.f32_round_to_int(_sf(bits), sf.RoundingMode.NEAR_EVEN, False).to_float()
    return int(min(127, max(lowest, value)))
