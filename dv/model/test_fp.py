"""Self-tests of the floating-point numerics (nh_fp) and of the model's ARRAY
floating-point path.

The vectorized operations are compared bit for bit with ``fl_fraction``, an
exact evaluation on Python fractions, over random and edge-case operands;
the conventions (signed zeros, infinities, canonical NaN, inputs with a zero
exponent field, flush to zero of results below 2^-126, BF16 and integer
conversions) against values worked out from Descriptors, jobs and numerics,
section "Floating-point conventions"; and BF16 matmul, convolution and
depthwise convolution through the model against float64 NumPy within the
error bound of the even/odd accumulation order.
"""

import struct
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import nh_desc as d  # noqa: E402
from model import nh_fp as fp  # noqa: E402
from model import nh_model  # noqa: E402

SEED_FP = 0xF1
NEG = 0x80000000


def bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def bf(value):
    """BF16 bits of a value exactly representable in BF16."""
    b = bits(value)
    assert b & 0xFFFF == 0, value
    return b >> 16


def random_fp32(rng, n, exp_lo=1, exp_hi=254):
    sign = rng.integers(0, 2, size=n).astype(np.uint32) << 31
    exp = rng.integers(exp_lo, exp_hi + 1, size=n).astype(np.uint32) << 23
    man = rng.integers(0, 1 << 23, size=n).astype(np.uint32)
    return (sign | exp | man).astype(np.uint32)


def edge_fp32():
    vals = [0, NEG, 1, 0x007FFFFF, 0x80000001, 0x00800000, 0x80800000, 0x00800001, 0x3F800000,
            0xBF800000, 0x3F800001, 0x4B800000, 0x33800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000,
            0xFF800000, 0x7FC00000, 0xFFC00001, 0x7F800001, 0x01000000, 0x00FFFFFF, 0x34000000]
    return np.array(vals, dtype=np.uint32)


def ref_binary(op, a_bits, b_bits):
    """``fl`` of a + b or a * b by fractions, with the IEEE 754 special
    cases and the block's zero signs."""
    a = fp.fraction_of(a_bits)
    b = fp.fraction_of(b_bits)
    if a is None or b is None:
        return fp.FP32_QNAN
    sa = (int(fp.daz(a_bits)) >> 31) & 1
    sb = (int(fp.daz(b_bits)) >> 31) & 1
    inf_a, inf_b = isinstance(a, str), isinstance(b, str)
    if op == "add":
        if inf_a and inf_b:
            return fp.FP32_QNAN if a != b else fp.fl_fraction(a)
        if inf_a or inf_b:
            return fp.fl_fraction(a if inf_a else b)
        exact = a + b
        if exact == 0:
            # x + (-x) is +0; (-0) + (-0) is -0.
            return NEG if (a == 0 and b == 0 and sa and sb) else 0
        return fp.fl_fraction(exact)
    sign = sa ^ sb
    if inf_a or inf_b:
        other = b if inf_a else a
        if not isinstance(other, str) and other == 0:
            return fp.FP32_QNAN
        return fp.FP32_INF | (NEG if sign else 0)
    exact = a * b
    if exact == 0:
        return NEG if sign else 0
    return fp.fl_fraction(exact)


def _pairs(rng, count):
    edge = edge_fp32()
    a = np.concatenate([np.repeat(edge, edge.size), random_fp32(rng, count)])
    b = np.concatenate([np.tile(edge, edge.size), random_fp32(rng, count)])
    # Close magnitudes (cancellation) and far ones (alignment beyond 24 bits).
    near = random_fp32(rng, count // 4, 100, 150)
    a = np.concatenate([a, near, near])
    b = np.concatenate([b, near ^ NEG ^ rng.integers(0, 4, size=near.size).astype(np.uint32),
                        (near + (rng.integers(20, 30, size=near.size) << 23)).astype(np.uint32)])
    return a.astype(np.uint32), b.astype(np.uint32)


def test_add_matches_fractions():
    rng = np.random.default_rng(SEED_FP)
    a, b = _pairs(rng, 3000)
    got = fp.fp32_add(a, b)
    for x, y, g in zip(a, b, got):
        assert int(g) == ref_binary("add", x, y), (hex(x), hex(y), hex(g))


def test_mul_matches_fractions():
    rng = np.random.default_rng(SEED_FP + 1)
    a, b = _pairs(rng, 3000)
    # Products around the flush threshold and the overflow threshold.
    lo_a = random_fp32(rng, 500, 50, 80)
    lo_b = random_fp32(rng, 500, 44, 50)
    hi_a = random_fp32(rng, 500, 190, 200)
    hi_b = random_fp32(rng, 500, 188, 194)
    a = np.concatenate([a, lo_a, hi_a])
    b = np.concatenate([b, lo_b, hi_b])
    got = fp.fp32_mul(a, b)
    for x, y, g in zip(a, b, got):
        assert int(g) == ref_binary("mul", x, y), (hex(x), hex(y), hex(g))


def test_mul_rounding_near_min_normal():
    """An exact product just below 2^-126 rounds to 2^-126 only when its
    24-bit rounding (unbounded exponent) reaches it; gradual underflow would
    round more values up."""
    # (1 + 2^-23) * 2^-64 times (1 - 2^-24 ...) chosen by fractions.
    one_less = bits(float(np.nextafter(np.float32(1.0), np.float32(0.0))))  # 1 - 2^-24
    x = bits(2.0**-63)
    below = fp.fp32_mul(np.array([x]), np.array([one_less]))[0]  # 2^-63 (1-2^-24): exact
    assert int(below) == bits(2.0**-63 * (1 - 2.0**-24))
    a = bits(2.0**-126 * (1 + 2.0**-23))
    b = bits(1 - 2.0**-24)
    # a*b = 2^-126 (1 + 2^-23 - 2^-24 - 2^-47): rounds to 2^-126 (1 + 2^-23).
    assert int(fp.fp32_mul(np.array([a]), np.array([b]))[0]) == fp.fl_fraction(
        fp.fraction_of(a) * fp.fraction_of(b))
    c = bits(2.0**-63)
    e = bits(2.0**-63 * (1 - 2.0**-24))  # c*e = 2^-126 (1 - 2^-24): flushed
    assert int(fp.fp32_mul(np.array([c]), np.array([e]))[0]) == 0
    f = bits(2.0**-63 * (1 - 2.0**-23))
    g = bits(1 - 2.0**-24)
    # exact 2^-126 (1 - 2^-23)(1 - 2^-24): below 2^-126 after rounding.
    assert int(fp.fp32_mul(np.array([c]), np.array([f]))[0]) == 0
    assert int(fp.fp32_mul(np.array([f]), np.array([g]))[0]) == fp.fl_fraction(
        fp.fraction_of(f) * fp.fraction_of(g))


def test_conventions():
    add = lambda x, y: int(fp.fp32_add(np.array([x], np.uint32), np.array([y], np.uint32))[0])
    mul = lambda x, y: int(fp.fp32_mul(np.array([x], np.uint32), np.array([y], np.uint32))[0])
    one, mone = bits(1.0), bits(-1.0)
    inf, minf = fp.FP32_INF, fp.FP32_INF | NEG
    assert add(one, mone) == 0  # x + (-x) = +0
    assert add(NEG, NEG) == NEG  # (-0) + (-0) = -0
    assert add(0, NEG) == 0
    assert add(inf, minf) == fp.FP32_QNAN
    assert mul(0, inf) == fp.FP32_QNAN
    assert mul(NEG, one) == NEG
    assert add(0xFFC12345, one) == fp.FP32_QNAN  # any NaN input
    assert add(0x7F800001, one) == fp.FP32_QNAN  # signalling NaN input
    assert add(0x00000001, 0) == 0  # subnormal input taken as zero
    assert add(0x80400000, 0) == 0  # -subnormal is -0, and -0 + +0 is +0
    assert add(0x80400000, NEG) == NEG
    assert mul(0x00400000, inf) == fp.FP32_QNAN  # subnormal is zero: 0 * inf
    assert add(0x7F7FFFFF, 0x7F7FFFFF) == inf  # overflow
    assert mul(0xFF7FFFFF, bits(2.0)) == minf
    assert add(0x00800001, 0x80800000) == 0  # 2^-149 result flushed, sign +
    assert add(0x80800001, 0x00800000) == NEG  # flushed to -0
    assert mul(bits(2.0**-100), bits(2.0**-30)) == 0
    assert mul(bits(-(2.0**-100)), bits(2.0**-30)) == NEG


def test_bf16_conversion():
    conv = lambda x: int(fp.fp32_to_bf16(np.array([x], np.uint32))[0])
    assert conv(0x3F808000) == 0x3F80  # tie, even stays
    assert conv(0x3F818000) == 0x3F82  # tie, odd rounds up
    assert conv(0x3F808001) == 0x3F81
    assert conv(0x3F807FFF) == 0x3F80
    assert conv(0x7F7FFFFF) == 0x7F80  # overflow to infinity
    assert conv(0xFF7F8000) == 0xFF80
    assert conv(0xFF7F7FFF) == 0xFF7F
    assert conv(0x7FC00000) == 0x7FC0
    assert conv(0xFFFFFFFF) == 0x7FC0
    assert conv(0x7F800001) == 0x7FC0  # a NaN whose upper half reads infinity
    assert conv(0xFF800000) == 0xFF80
    assert conv(0x80000000) == 0x8000
    assert conv(0x00000001) == 0x0000


def test_bf16_conversion_matches_fractions():
    rng = np.random.default_rng(SEED_FP + 2)
    x = random_fp32(rng, 4000)
    got = fp.fp32_to_bf16(x)
    for v, g in zip(x, got):
        exact = fp.fraction_of(v)
        # BF16 rounding: 8 significant bits, as fl at 24 bits applied to the
        # value scaled so that only 8 bits remain is not available; evaluate
        # directly on the bit pattern's value.
        sign = -1 if v >> 31 else 1
        e = ((int(v) >> 23) & 0xFF) - 127
        scaled = abs(exact) / Fraction(2)**(e - 7)
        sig = scaled.numerator // scaled.denominator
        rest = scaled - sig
        if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and sig & 1):
            sig += 1
        val = sign * sig * Fraction(2)**(e - 7)
        ref = fp.fl_fraction(val) >> 16 if abs(val) < Fraction(2)**128 else (
            0x7F80 | (0x8000 if sign < 0 else 0))
        assert int(g) == ref, hex(v)


def test_int_conversions():
    to_int = lambda x, lo=fp.INT32_MIN, hi=fp.INT32_MAX: int(
        fp.fp32_to_int(np.array([x], np.uint32), lo, hi)[0])
    assert to_int(bits(2.5)) == 2
    assert to_int(bits(3.5)) == 4
    assert to_int(bits(-2.5)) == -2
    assert to_int(bits(-0.5)) == 0
    assert to_int(bits(0.5000001)) == 1
    assert to_int(bits(2.0**31)) == fp.INT32_MAX
    assert to_int(bits(-(2.0**31))) == fp.INT32_MIN
    assert to_int(bits(-(2.0**32))) == fp.INT32_MIN
    assert to_int(fp.FP32_INF) == fp.INT32_MAX
    assert to_int(fp.FP32_INF | NEG) == fp.INT32_MIN
    assert to_int(fp.FP32_QNAN) == 0
    assert to_int(0x00400000) == 0
    assert to_int(bits(200.0), -128, 127) == 127
    to_fp = lambda v: int(fp.int_to_fp32(np.array([v]))[0])
    for v in (0, 1, -1, (1 << 24) + 1, (1 << 24) + 3, fp.INT32_MAX, fp.INT32_MIN, 16777217,
              -16777219, 0x7FFFFFC0, 0x7FFFFF80 + 0x40):
        assert to_fp(v) == fp.fl_fraction(Fraction(v)), v
    rng = np.random.default_rng(SEED_FP + 3)
    vals = rng.integers(fp.INT32_MIN, fp.INT32_MAX, size=3000, endpoint=True)
    got = fp.int_to_fp32(vals)
    for v, g in zip(vals, got):
        assert int(g) == fp.fl_fraction(Fraction(int(v)))


def test_paired_sum_order():
    """E takes the even k and O the odd k, each rounded per step from +0:
    1 + 2^-24 + 2^-24 differs with the order, and E = -0 only by the rule."""
    one = bits(1.0)
    tiny = bits(2.0**-24)
    prods = [np.array([v], np.uint32) for v in (one, one, tiny, 0, tiny, 0)]
    # E = fl(fl(1 + 2^-24) + 2^-24) = 1 (ties to even twice); O = 1; sum 2.
    assert int(fp.paired_sum(prods, (1,))[0]) == bits(2.0)
    prods = [np.array([v], np.uint32) for v in (one, tiny, 0, tiny)]
    # E = 1, O = 2^-23: 1 + 2^-23 exactly.
    assert int(fp.paired_sum(prods, (1,))[0]) == bits(1.0 + 2.0**-23)
    prods = [np.array([NEG], np.uint32)] * 3
    assert int(fp.paired_sum(prods, (1,))[0]) == 0  # +0 start: +0 + -0 = +0
    assert int(fp.paired_sum([], (1,))[0]) == 0


# ------------------------------------------------------------ model, ARRAY path

SPAD = 0
MEM_REC = 0x8000


def _model():
    model = nh_model.NpuModel(nh_model.ModelConfig.smallcell())
    return model


def _run(model, descs):
    base = 0x10000
    size = 32
    model.setup_ring(0, base, size)
    ring = d.Ring(base, size)
    prod = ring.push(model, [d.job_begin(1)] + descs + [d.job_end(1, MEM_REC)])
    model.doorbell(0, prod)
    model.run()


def _bf16_values(rng, shape, spread=4):
    """Random BF16 values (bits) with exponents spread around 1."""
    sign = rng.integers(0, 2, size=shape).astype(np.uint32) << 15
    exp = (127 + rng.integers(-spread, spread + 1, size=shape)).astype(np.uint32) << 7
    man = rng.integers(0, 128, size=shape).astype(np.uint32)
    return (sign | exp | man).astype(np.uint16)


def _f64(b16):
    return fp.to_f64(fp.bf16_to_fp32(b16))


def _records(n, bias_bits, scale_bits, zb=0):
    to_i32 = lambda u: int(u) - (1 << 32) if int(u) >= (1 << 31) else int(u)
    return d.param_records([to_i32(b) for b in bias_bits], [to_i32(s) for s in scale_bits],
                           0, zb)


def _bound(abs_terms, k_count):
    """Error bound of the even/odd order: each partial sum of ceil(K/2)
    terms has relative error at most gamma = n u / (1 - n u) against the sum
    of absolute values, plus one rounding of E + O (u = 2^-24)."""
    u = 2.0**-24
    nterm = (k_count + 1) // 2 + 1
    return nterm * u / (1 - nterm * u) * abs_terms + 2.0**-120


@pytest.mark.parametrize("a_kmajor,b_kmajor", [(False, False), (True, True), (False, True)])
def test_bf16_matmul_model(a_kmajor, b_kmajor):
    rng = np.random.default_rng(SEED_FP + 10 + 2 * a_kmajor + b_kmajor)
    m, n, k = 5, 6, 21
    a = _bf16_values(rng, (m, k))
    b = _bf16_values(rng, (k, n))
    model = _model()
    a_stride = 64
    b_stride = 64
    a_img = np.zeros((64 if a_kmajor else m, a_stride // 2), np.uint16)
    b_img = np.zeros((64 if b_kmajor else n, b_stride // 2), np.uint16)
    if a_kmajor:
        a_img[:k, :m] = a.T
    else:
        a_img[:m, :k] = a
    if b_kmajor:
        b_img[:k, :n] = b
    else:
        b_img[:n, :k] = b.T
    a_addr, b_addr, p_addr, c_addr = 0, 0x1000, 0x2000, 0x2400
    model.spad_write(a_addr, a_img.astype("<u2").tobytes())
    model.spad_write(b_addr, b_img.astype("<u2").tobytes())
    scale = np.full(n, bits(1.0), np.uint32)
    bias = np.array([bits(float(v)) for v in rng.normal(size=n)], np.uint32)
    model.spad_write(p_addr, _records(n, bias, scale))
    desc = d.matmul(1, a_addr, b_addr, c_addr, p_addr, m, n, k, a_stride, b_stride, 32,
                    a_signed=False, b_signed=False, a_kmajor=a_kmajor, b_kmajor=b_kmajor,
                    in_fmt="bf16", out_fmt="fp32", bias=True)
    _run(model, [desc])
    assert model.log[-2].status == d.ST_OK
    out = np.frombuffer(bytes(model.spad_read(c_addr, 32 * m)), "<u4").reshape(m, 8)[:, :n]
    ref = _f64(a) @ _f64(b) + fp.to_f64(bias)[None, :]
    got = fp.to_f64(out)
    abs_terms = np.abs(_f64(a)) @ np.abs(_f64(b)) + np.abs(fp.to_f64(bias))[None, :]
    # Three roundings after the sums: E + O (in the bound), + bias, * 1.0.
    bound = _bound(abs_terms, k) + 2 * 2.0**-24 * abs_terms
    assert np.all(np.abs(got - ref) <= bound)
    # Bit for bit against an independent scalar evaluation of the order.
    for i in range(m):
        for j in range(n):
            e = o = Fraction(0)
            e_bits = o_bits = 0
            for kk in range(k):
                p = fp.fraction_of(fp.bf16_to_fp32(a[i, kk])) * fp.fraction_of(
                    fp.bf16_to_fp32(b[kk, j]))
                if kk % 2 == 0:
                    e_bits = fp.fl_fraction(fp.fraction_of(e_bits) + p)
                else:
                    o_bits = fp.fl_fraction(fp.fraction_of(o_bits) + p)
            acc = fp.fl_fraction(fp.fraction_of(e_bits) + fp.fraction_of(o_bits))
            val = fp.fl_fraction(fp.fraction_of(acc) + fp.fraction_of(bias[j]))
            assert int(out[i, j]) == val, (i, j)


def test_bf16_conv_and_dwconv_model():
    rng = np.random.default_rng(SEED_FP + 20)
    batch, h, w, c, n, kh, kw = 1, 5, 6, 3, 4, 2, 3
    sh, sw, dh, dw = 2, 1, 1, 2
    oh = (h - (kh - 1) * dh - 1) // sh + 1
    ow = (w - (kw - 1) * dw - 1) // sw + 1
    c_pitch = 8  # bytes: 3 BF16 channels rounded up to 8 bytes
    x = _bf16_values(rng, (batch, h, w, c))
    wt = _bf16_values(rng, (n, kh, kw, c))
    img = np.zeros((batch, h, w, c_pitch // 2), np.uint16)
    img[..., :c] = x
    a_stride = w * c_pitch
    model = _model()
    model.spad_write(0, img.astype("<u2").tobytes())
    b_stride = kh * kw * c_pitch
    wimg = np.zeros((n, kh * kw, c_pitch // 2), np.uint16)
    wimg[..., :c] = wt.reshape(n, kh * kw, c)
    model.spad_write(0x800, wimg.astype("<u2").tobytes())
    scale = np.full(n, bits(0.5), np.uint32)
    model.spad_write(0xC00, _records(n, np.zeros(n, np.uint32), scale))
    conv = d.conv(1, 0, 0x800, 0x1000, 0xC00, n=n, cin=c, batch=batch, oh=oh, ow=ow, kh=kh,
                  kw=kw, a_stride=a_stride, b_stride=b_stride, c_stride=8,
                  img_stride=h * a_stride, c_pitch=c_pitch, sh=sh, sw=sw, dh=dh, dw=dw,
                  a_signed=False, b_signed=False, in_fmt="bf16", out_fmt="bf16", bias=False)
    # Depthwise over the same input: N = C = 3, weights [tap][8 bytes].
    dw_w = _bf16_values(rng, (kh * kw, c))
    dimg = np.zeros((kh * kw, 4), np.uint16)
    dimg[:, :c] = dw_w
    model.spad_write(0x1400, dimg.astype("<u2").tobytes())
    model.spad_write(0x1800, _records(c, np.zeros(c, np.uint32), np.full(c, bits(1.0),
                                                                          np.uint32)))
    dwc = d.dwconv(1, 0, 0x1400, 0x1C00, 0x1800, ch=c, batch=batch, oh=oh, ow=ow, kh=kh, kw=kw,
                   a_stride=a_stride, b_stride=8, c_stride=16, img_stride=h * a_stride,
                   c_pitch=c_pitch, sh=sh, sw=sw, dh=dh, dw=dw, a_signed=False, b_signed=False,
                   in_fmt="bf16", out_fmt="fp32", bias=False)
    _run(model, [conv, dwc])
    assert [e.status for e in model.log if e.op in ("CONV", "DWCONV")] == [d.ST_OK, d.ST_OK]
    xs = _f64(x)
    patches = np.zeros((batch * oh * ow, kh, kw, c))
    for oy in range(oh):
        for ox in range(ow):
            for ky in range(kh):
                for kx in range(kw):
                    patches[oy * ow + ox, ky, kx] = xs[0, oy * sh + ky * dh, ox * sw + kx * dw]
    ref = patches.reshape(-1, kh * kw * c) @ _f64(wt).reshape(n, -1).T * 0.5
    absr = np.abs(patches.reshape(-1, kh * kw * c)) @ np.abs(_f64(wt).reshape(n, -1).T) * 0.5
    raw = np.frombuffer(bytes(model.spad_read(0x1000, 8 * oh * ow)), "<u2").reshape(-1, 4)
    got = _f64(raw[:, :n])
    # BF16 store: one more rounding of 2^-8 relative.
    bound = _bound(absr, kh * kw * c) + 2.0**-24 * absr + 2.0**-8 * np.abs(ref)
    assert np.all(np.abs(got - ref) <= bound * 1.0001)
    dref = np.einsum("mtc,tc->mc", patches.reshape(-1, kh * kw, c), _f64(dw_w))
    dabs = np.einsum("mtc,tc->mc", np.abs(patches.reshape(-1, kh * kw, c)), np.abs(_f64(dw_w)))
    draw = np.frombuffer(bytes(model.spad_read(0x1C00, 16 * oh * ow)), "<u4").reshape(-1, 4)
    dgot = fp.to_f64(draw[:, :c])
    assert np.all(np.abs(dgot - dref) <= _bound(dabs, kh * kw) + 2.0**-24 * dabs)


def test_int8_layer_with_fp_outputs():
    """INT8 inputs on the floating-point path (FP32 and BF16 outputs; INT8
    and INT32 outputs of INT8 inputs take the integer path):
    f = fl(wrap32(acc + bias)), v = fl(f * scale)."""
    rng = np.random.default_rng(SEED_FP + 30)
    m, n, k = 4, 4, 8
    a = rng.integers(-128, 128, size=(m, k)).astype(np.int8)
    b = rng.integers(-128, 128, size=(k, n)).astype(np.int8)
    zb = np.array([3, -2, 0, 7])
    bias = np.array([1000, -5, 1 << 30, 123456789], dtype=np.int64)
    scales = [0.01, -1.5, 2.0**-20, 3.0e-3]
    acc = (a.astype(np.int64)) @ (b.astype(np.int64) - zb[None, :])
    outs = {}
    for fmt in ("fp32", "bf16"):
        model = _model()
        model.spad_write(0, a.view(np.uint8).tobytes())
        model.spad_write(0x100, np.ascontiguousarray(b.T).view(np.uint8).tobytes())
        recs = d.param_records(bias.tolist(), [struct.unpack("<i", struct.pack("<f", s))[0]
                                               for s in scales], 0, zb.tolist())
        model.spad_write(0x200, recs)
        desc = d.matmul(1, 0, 0x100, 0x400, 0x200, m, n, k, 8, 8, 16, a_signed=True,
                        b_signed=True, in_fmt="int8", out_fmt=fmt, bias=True, out_zp=-3)
        _run(model, [desc])
        outs[fmt] = bytes(model.spad_read(0x400, 16 * m))
    v = []
    for i in range(m):
        row = []
        for j in range(n):
            s = int(acc[i, j] + bias[j])
            s = ((s + (1 << 31)) % (1 << 32)) - (1 << 31)
            f_val = fp.fl_fraction(Fraction(s))
            row.append(fp.fl_fraction(fp.fraction_of(f_val) * fp.fraction_of(bits(scales[j]))))
        v.append(row)
    v = np.array(v, dtype=np.uint32)
    assert np.array_equal(np.frombuffer(outs["fp32"], "<u4").reshape(m, 4), v)
    assert np.array_equal(np.frombuffer(outs["bf16"], "<u2").reshape(m, 8)[:, :n],
                          fp.fp32_to_bf16(v))


def test_bf16_integer_outputs():
    """BF16 inputs with INT32 and INT8 outputs: int32(v) rounds half to even
    and saturates; INT8 adds OUT_ZP, saturates and clips."""
    vals = [2.5, 3.5, -2.5, -0.5, 1.5e9, 3.0e9, -3.0e9, 126.0, 130.0, -200.0, 40.0, -41.0]
    n = len(vals)
    scale = np.array([bits(v) for v in vals], np.uint32)
    outs = {}
    for fmt in ("int32", "int8"):
        model = _model()
        a = np.array([bf(1.0)] + [0] * 7, np.uint16)
        b = np.zeros((n, 8), np.uint16)
        b[:, 0] = bf(1.0)
        model.spad_write(0, a.astype("<u2").tobytes())
        model.spad_write(0x100, b.astype("<u2").tobytes())
        model.spad_write(0x400, _records(n, np.zeros(n, np.uint32), scale))
        desc = d.matmul(1, 0, 0x100, 0x800, 0x400, 1, n, 1, 16, 16, 64, a_signed=False,
                        b_signed=False, in_fmt="bf16", out_fmt=fmt, bias=False, out_zp=5,
                        out_signed=True, clip=(-100, 120) if fmt == "int8" else None)
        _run(model, [desc])
        outs[fmt] = bytes(model.spad_read(0x800, 4 * n))
    i32 = [2, 4, -2, 0, 1500000000, 2147483647, -2147483648, 126, 130, -200, 40, -41]
    assert list(np.frombuffer(outs["int32"], "<i4")) == i32
    i8 = [min(max(min(max(v + 5, -128), 127), -100), 120) for v in i32]
    assert list(np.frombuffer(outs["int8"][:n], np.int8)) == i8


def test_bf16_special_values_model():
    """Signed zeros, infinities, NaN and subnormal BF16 operands through a
    1x1xK matmul."""
    cases = [
        ([bf(1.0), bf(-1.0)], [bf(1.0), bf(1.0)], 0),  # E = 1, O = -1: +0
        ([0x8000, 0x8000], [bf(1.0), bf(1.0)], 0),  # -0 products into +0 sums: +0
        ([0x7F80, 0x3F80], [bf(1.0), bf(1.0)], fp.FP32_INF),
        ([0x7F80, 0xFF80], [bf(1.0), bf(1.0)], fp.FP32_QNAN),  # inf - inf
        ([0x7F80, 0x0000], [0x0000, bf(1.0)], fp.FP32_QNAN),  # inf * 0
        ([0x7F80, 0x3F80], [0x0001, bf(1.0)], fp.FP32_QNAN),  # subnormal is 0: inf * 0
        ([0xFFC1, 0x3F80], [bf(1.0), bf(1.0)], fp.FP32_QNAN),
        ([0x0040, 0x3F80], [bf(1.0), bf(2.0)], bits(2.0)),  # subnormal input dropped
        ([bf(2.0**-100), 0x3F80], [bf(2.0**-30), 0x0000], 0),  # product flushed
        ([0x7F7F, 0x7F7F], [0x7F7F, bf(1.0)], fp.FP32_INF),  # product overflow
        ([0x7F7F, 0x7F7F], [bf(1.0), bf(1.0)], fp.FP32_INF),  # E + O overflows at the drain
        ([0x7F7F, 0xFF7F], [bf(1.0), bf(1.0)], 0),  # max - max: +0
    ]
    for a_vals, b_vals, expect in cases:
        model = _model()
        a = np.zeros(8, np.uint16)
        a[:2] = a_vals
        b = np.zeros(8, np.uint16)
        b[:2] = b_vals
        model.spad_write(0, a.astype("<u2").tobytes())
        model.spad_write(0x100, b.astype("<u2").tobytes())
        model.spad_write(0x200, _records(1, [0], [bits(1.0)]))
        desc = d.matmul(1, 0, 0x100, 0x400, 0x200, 1, 1, 2, 16, 16, 8, a_signed=False,
                        b_signed=False, in_fmt="bf16", out_fmt="fp32", bias=False)
        _run(model, [desc])
        got = int(np.frombuffer(bytes(model.spad_read(0x400, 4)), "<u4")[0])
        assert got == expect, (a_vals, b_vals, hex(got), hex(expect))


def test_bf16_descriptor_errors():
    """BF16 operands have no zero points: A_ZP, A_SIGNED, B_SIGNED and the
    records' B zero points must be zero."""
    for kw in ({"a_zp": 1}, {"a_signed": True}, {"b_signed": True}):
        model = _model()
        model.faults.sev[d.FLT_DESC] = d.SEV_LOG
        args = dict(a_signed=False, b_signed=False, in_fmt="bf16", out_fmt="fp32")
        args.update(kw)
        _run(model, [d.matmul(1, 0, 0x100, 0x400, 0x200, 1, 1, 2, 16, 16, 8, **args)])
        assert model.log[-2].status == d.ST_DESC_ERR, kw
    model = _model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    model.spad_write(0x200, _records(1, [0], [bits(1.0)], zb=5))
    _run(model, [d.matmul(1, 0, 0x100, 0x400, 0x200, 1, 1, 2, 16, 16, 8, a_signed=False,
                          b_signed=False, in_fmt="bf16", out_fmt="fp32")])
    assert model.log[-2].status == d.ST_DESC_ERR


def test_paired_sum_skipped_terms():
    """A skipped term (HM_K) leaves its partial sum unchanged and the other
    terms keep the parity of their k."""
    one = bits(1.0)
    tiny = bits(2.0**-24)
    prods = [np.array([v], np.uint32) for v in (one, tiny, tiny, tiny, tiny, tiny)]
    full = int(fp.paired_sum(prods, (1,))[0])
    assert full == bits(1.0 + 2.0**-22)
    skipped = list(prods)
    skipped[1] = None  # O loses one 2^-24: O = 2^-23, E = 1
    assert int(fp.paired_sum(skipped, (1,))[0]) == bits(1.0 + 2.0**-23)
    rng = np.random.default_rng(SEED_FP + 40)
    model_desc_k = 9
    a = _bf16_values(rng, (3, model_desc_k))
    b = _bf16_values(rng, (model_desc_k, 2))
    spad = np.zeros(4096, np.uint8)
    spad[0:3 * 32] = np.frombuffer(np.pad(a, ((0, 0), (0, 16 - model_desc_k))).astype(
        "<u2").tobytes(), np.uint8)
    spad[512:512 + 2 * 32] = np.frombuffer(np.pad(b.T, ((0, 0), (0, 16 - model_desc_k))).astype(
        "<u2").tobytes(), np.uint8)
    f = dict(a=0, b=512, m=3, n=2, k=model_desc_k, a_stride=32, b_stride=32, a_kmajor=False,
             b_kmajor=False)
    keep = np.array([k % 3 != 1 for k in range(model_desc_k)])
    got = fp.bf16_accumulate(spad, f, "matmul", keep)
    for i in range(3):
        for j in range(2):
            terms = [fp.bf16_mul(np.uint32(a[i, k]), np.uint32(b[k, j])) if keep[k] else None
                     for k in range(model_desc_k)]
            assert int(got[i, j]) == int(fp.paired_sum(terms, ()))


# ---------------------------------------------------------------------------
# BF16: the records' B zero point (operand sequencer, BF16)
# ---------------------------------------------------------------------------

ZB_A, ZB_B, ZB_P, ZB_C, ZB_KL = 0x0000, 0x0800, 0x1000, 0x1400, 0x3000
ZB_FILL = 0x3C
ZB_CONFIGS = {"smallcell": nh_model.ModelConfig.smallcell,
              "macrocell": nh_model.ModelConfig.macrocell}


def _zb_run(cfg_name, n, zb_col, mask=None):
    """One BF16 MATMUL (M = ARRAY_ROWS, K = 16, FP32 output) whose records
    are zero but for byte 9 of record ``zb_col`` (None: none), over a
    filled output region; with ``mask`` a HM_N head mask (HEAD_N =
    ARRAY_COLS). Returns (model, C stride, M)."""
    model = nh_model.NpuModel(ZB_CONFIGS[cfg_name](mem_size=1 << 20))
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    model.reg_write(d.REG_KL_BASE, ZB_KL)
    rows, cols = model.cfg.array_rows, model.cfg.array_cols
    rng = np.random.default_rng(SEED_FP + 50)
    m, k = rows, 16
    a = _bf16_values(rng, (m, k))
    b = _bf16_values(rng, (k, n))
    model.spad_write(ZB_A, a.astype("<u2").tobytes())
    model.spad_write(ZB_B, np.ascontiguousarray(b.T).astype("<u2").tobytes())
    recs = bytearray(_records(n + 1, [0] * (n + 1), [bits(1.0)] * (n + 1)))
    if zb_col is not None:
        recs[16 * zb_col + 9] = 0x01
    model.spad_write(ZB_P, bytes(recs))
    c_st = 4 * n
    model.spad_write(ZB_C, bytes([ZB_FILL] * (m * c_st)))
    hm = {}
    if mask is not None:
        model.spad_write(ZB_KL, d.keep_slot([], mask))
        hm = dict(kl=0, kl_heads=True, hm_n=True, head_n=cols)
    desc = d.matmul(1, ZB_A, ZB_B, ZB_C, ZB_P, m, n, k, 2 * k, 2 * k, c_st, a_signed=False,
                    b_signed=False, in_fmt="bf16", out_fmt="fp32", bias=False, **hm)
    _run(model, [desc])
    return model, c_st, m


def _zb_columns(model, c_st, m, n):
    raw = np.frombuffer(bytes(model.spad_read(ZB_C, m * c_st)), np.uint8).reshape(m, c_st)
    return [raw[:, 4 * c:4 * c + 4].tobytes() for c in range(n)]


@pytest.mark.parametrize("cfg_name", ["smallcell", "macrocell"])
@pytest.mark.parametrize("where", ["first", "second_block", "narrow_last_block",
                                   "past_n", "pruned_head", "kept_head"])
def test_bf16_record_zero_point(cfg_name, where):
    """A nonzero byte 9 in a record the command reads ends it with DESC_ERR
    and an operand-sequencer DESC event with check bit 4; the column blocks
    before the failing block are written as without the error, that block
    and the later ones are not. Records past N and records of pruned heads
    (HM_N) are not read, so not checked."""
    cols = ZB_CONFIGS[cfg_name]().array_cols
    n = 3 * cols if where in ("pruned_head", "kept_head") else 2 * cols + 2
    mask = 0b101 if where in ("pruned_head", "kept_head") else None
    zb_col, first_bad = {
        "first": (0, 0),
        "second_block": (cols + 1, cols),
        "narrow_last_block": (2 * cols + 1, 2 * cols),
        "past_n": (n, None),
        "pruned_head": (cols + 1, None),
        "kept_head": (2 * cols, 2 * cols),
    }[where]
    ref_model, c_st, m = _zb_run(cfg_name, n, None, mask)
    assert ref_model.log[-2].status == d.ST_OK
    ref = _zb_columns(ref_model, c_st, m, n)
    model, _, _ = _zb_run(cfg_name, n, zb_col, mask)
    got = _zb_columns(model, c_st, m, n)
    fill = bytes([ZB_FILL] * (4 * m))
    kept = [mask is None or mask >> (c // cols) & 1 for c in range(n)]
    if first_bad is None:
        assert model.log[-2].status == d.ST_OK
        assert not model.faults.events
        first_bad = n
    else:
        assert model.log[-2].status == d.ST_DESC_ERR
        assert [(e.src, e.info, e.info_specified) for e in model.faults.events] == [
            (d.FLT_DESC, 1 << 4, True)]
        assert model.faults.first_info == 1 << 4  # check bit 4 (BF16 zero points)
    for c in range(n):
        if kept[c] and c < first_bad:
            assert got[c] == ref[c] and ref[c] != fill, c
        else:
            assert got[c] == fill, c
