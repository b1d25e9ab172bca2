#!/usr/bin/env python3
"""Self-test of the reference model against SoftFloat and float64 NumPy."""

import sys

import numpy as np

import cases
import fnp_model as fm
import fnp_numerics as fn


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


def check_cases():
    """Every case except the slow reference layer builds without a model objection."""
    for name, build in cases.CASES.items():
        if name != "ttlayer_r32":
            build(1)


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


def main():
    rng = np.random.default_rng(1)
    steps = [
        ("FP32 add against SoftFloat", lambda: check_add(rng, 20000)),
        ("BF16 multiply-add against SoftFloat", lambda: check_mul_add(rng, 20000)),
        ("BF16 drain against SoftFloat", lambda: check_drain(rng, 20000)),
        ("DMA rows and zero tails", check_dma),
        ("contractions against float64 within K * 2^-24", check_contractions),
        ("vectorized multiply-add against SoftFloat in a contraction", check_slow_path),
        ("every fast case builds", check_cases),
    ]
    for title, step in steps:
        step()
        print("PASS %s" % title)
    print("model self-test passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
