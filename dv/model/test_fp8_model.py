"""Self-tests of the model's FP8 inputs (IN_FMT FP8 E4M3 and FP8 E5M2).

Descriptors, jobs and numerics, ARRAY: an FP8 element is widened exactly to
BF16 before the array (+-0 to +-0, E5M2 +-inf to BF16 +-inf, every NaN to
0x7FC0), and the command is then the BF16 command on the widened operands,
one byte per element in the scratchpad with the INT8 address formulas. The
tests here check:

* the widening of all 256 codes of both formats against a decoding written
  here from the format definition (sign, exponent with its bias, mantissa,
  subnormals, the NaN and infinity codes), against ml_dtypes' own
  conversions to float32 and to BF16 and against onnxruntime's Cast of the
  ONNX FP8 types to FLOAT, and that every finite widened value is a BF16
  normal or zero;
* that the operand addresses of a one-byte floating-point operand are those
  of the INT8 command (every layout, CONV and DWCONV);
* that an FP8 MATMUL, CONV and DWCONV equal, bit for bit, the BF16 command
  on the widened operands stored as BF16 (the definition), over every code
  of the format and every output format;
* independently of the model's BF16 path, random finite FP8 matmuls against
  float64 NumPy within the error bound of the even/odd accumulation order;
* special values (NaN, E5M2 infinities, the largest finite value, the
  subnormals, -0) against a scalar evaluation of the BF16 accumulation on
  exact fractions;
* the descriptor checks: A_ZP, A_SIGNED and B_SIGNED nonzero, a record B
  zero point, IN_FMT 5..15, SPARSE, GROUPED, A_PLANE, K above 32767, and
  the C_PITCH of one-byte elements.
"""

import struct
import sys
from fractions import Fraction
from pathlib import Path

import ml_dtypes
import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import nh_checks  # noqa: E402
from model import nh_desc as d  # noqa: E402
from model import nh_fp as fp  # noqa: E402
from model import nh_model  # noqa: E402
from model import nh_numerics  # noqa: E402
from model import nh_onnx_fp  # noqa: E402
from model.test_fp import _records, _run, bits, ref_binary  # noqa: E402

SEED_FP8 = 0xF8
FMTS = {"e4m3": d.FMT_FP8E4M3, "e5m2": d.FMT_FP8E5M2}
# Format definition: (exponent bits, mantissa bits, bias).
LAYOUT = {d.FMT_FP8E4M3: (4, 3, 7), d.FMT_FP8E5M2: (5, 2, 15)}
DTYPES = {d.FMT_FP8E4M3: ml_dtypes.float8_e4m3fn, d.FMT_FP8E5M2: ml_dtypes.float8_e5m2}
OUT_FMTS = ("fp32", "bf16", "int32", "int8")
U = 2.0**-24


# ------------------------------------------------------------ format definition


def decode_fp8(code, in_fmt):
    """Value of one FP8 code from the format definition: a Fraction, 'inf',
    '-inf' or None (NaN); ``(-1)**s`` and the sign of zero as (value, sign)."""
    ebits, mbits, bias = LAYOUT[in_fmt]
    sign = code >> 7 & 1
    exp = code >> mbits & ((1 << ebits) - 1)
    man = code & ((1 << mbits) - 1)
    top = (1 << ebits) - 1
    if in_fmt == d.FMT_FP8E4M3:
        if exp == top and man == (1 << mbits) - 1:
            return None, sign  # S.1111.111: NaN, no infinities
    elif exp == top:
        return (None if man else ("-inf" if sign else "inf")), sign
    if exp == 0:
        mag = Fraction(man, 1 << mbits) * Fraction(2)**(1 - bias)
    else:
        mag = (1 + Fraction(man, 1 << mbits)) * Fraction(2)**(exp - bias)
    return (-mag if sign else mag), sign


def bf16_of(value, sign):
    """BF16 bits of an exactly representable value (asserted)."""
    if value is None:
        return fp.BF16_QNAN
    if isinstance(value, str):
        return 0xFF80 if value == "-inf" else 0x7F80
    if value == 0:
        return 0x8000 if sign else 0x0000
    f32 = fp.fl_fraction(value)
    assert fp.fraction_of(f32) == value, value  # exact in FP32
    assert f32 & 0xFFFF == 0, value  # and in BF16
    return f32 >> 16


@pytest.mark.parametrize("name", sorted(FMTS))
def test_widening_all_codes(name):
    in_fmt = FMTS[name]
    codes = np.arange(256, dtype=np.uint8)
    got = fp.fp8_to_bf16(codes, in_fmt)
    assert got.dtype == np.uint16 and got.shape == (256,)
    # Against the format definition.
    want = np.array([bf16_of(*decode_fp8(int(c), in_fmt)) for c in codes], np.uint16)
    assert np.array_equal(got, want), [hex(int(c)) for c in codes[got != want]]
    # Against ml_dtypes: float32 (exact, low half zero) and BF16 conversions.
    f32 = codes.view(DTYPES[in_fmt]).astype(np.float32)
    nan = np.isnan(f32)
    f32_bits = f32.view(np.uint32)
    assert np.all(f32_bits[~nan] & 0xFFFF == 0)
    assert np.array_equal(got[~nan], (f32_bits[~nan] >> 16).astype(np.uint16))
    assert np.all(got[nan] == fp.BF16_QNAN)
    b16 = codes.view(DTYPES[in_fmt]).astype(ml_dtypes.bfloat16).view(np.uint16)
    assert np.array_equal(got[~nan], b16[~nan])
    # Against onnxruntime's decoding of the ONNX FP8 types.
    ort32 = nh_onnx_fp.widen_fp8(codes, name)
    assert np.array_equal(np.isnan(ort32), nan)
    assert np.array_equal(ort32.view(np.uint32)[~nan] >> 16, got[~nan].astype(np.uint32))
    # Widened values: zero, or a BF16 normal (exponent field 1..254), or the
    # E5M2 infinities and the canonical NaN.
    exp = (got >> 7) & 0xFF
    finite = ~nan & (exp != 0xFF)
    assert np.all((exp[finite] != 0) | ((got[finite] & 0x7FFF) == 0))
    # The DAZ of the BF16 path leaves every widened value as it is.
    assert np.array_equal(fp.daz(fp.bf16_to_fp32(got)), fp.bf16_to_fp32(got))


def test_format_special_codes():
    """The codes of the rule sheet's format definitions."""
    e4, e5 = d.FMT_FP8E4M3, d.FMT_FP8E5M2
    w4 = fp.fp8_to_bf16(np.arange(256, dtype=np.uint8), e4)
    w5 = fp.fp8_to_bf16(np.arange(256, dtype=np.uint8), e5)
    as_float = lambda b16: float(fp.to_f64(fp.bf16_to_fp32(b16)))
    # E4M3: NaN only at S.1111.111, no infinity, largest finite 448,
    # subnormals 2^-9 .. 7*2^-9.
    assert sorted(np.flatnonzero(w4 == fp.BF16_QNAN)) == [0x7F, 0xFF]
    assert not np.any((w4 & 0x7FFF) == 0x7F80)
    assert as_float(w4[0x7E]) == 448.0 and as_float(w4[0xFE]) == -448.0
    assert as_float(w4[0x01]) == 2.0**-9 and as_float(w4[0x07]) == 7 * 2.0**-9
    assert as_float(w4[0x08]) == 2.0**-6  # smallest normal
    # E5M2: exponent 31 with mantissa 0 infinity, else NaN; largest 57344.
    assert sorted(np.flatnonzero(w5 == fp.BF16_QNAN)) == [0x7D, 0x7E, 0x7F, 0xFD, 0xFE, 0xFF]
    assert (int(w5[0x7C]), int(w5[0xFC])) == (0x7F80, 0xFF80)
    assert as_float(w5[0x7B]) == 57344.0
    assert as_float(w5[0x01]) == 2.0**-16 and as_float(w5[0x03]) == 3 * 2.0**-16
    # Signed zeros.
    for w in (w4, w5):
        assert (int(w[0x00]), int(w[0x80])) == (0x0000, 0x8000)


# ------------------------------------------------------------ addressing


def _fields(kind, rng, a_kmajor=False, b_kmajor=False):
    """Decoded fields of a random legal ARRAY descriptor with one-byte
    elements (INT8 formulas)."""
    if kind == "matmul":
        desc = d.matmul(1, 0x40, 0x800, 0x1000, 0x1800, int(rng.integers(1, 9)),
                        int(rng.integers(1, 9)), int(rng.integers(1, 20)), 24, 40, 64,
                        a_signed=False, b_signed=False, a_kmajor=a_kmajor, b_kmajor=b_kmajor)
    elif kind == "conv":
        desc = d.conv(1, 0x40, 0x800, 0x1000, 0x1800, n=3, cin=5, batch=2, oh=2, ow=3, kh=2,
                      kw=3, a_stride=64, b_stride=48 if not b_kmajor else 8, c_stride=8,
                      img_stride=512, c_pitch=8, sh=2, sw=1, dh=1, dw=2, a_signed=False,
                      b_signed=False, b_kmajor=b_kmajor)
    else:
        desc = d.dwconv(1, 0x40, 0x800, 0x1000, 0x1800, ch=5, batch=2, oh=2, ow=3, kh=2, kw=3,
                        a_stride=64, b_stride=8, c_stride=8, img_stride=512, c_pitch=8, sh=2,
                        sw=1, dh=1, dw=2, a_signed=False, b_signed=False)
    f = dict(d.decode(desc))
    if kind != "matmul":
        f["m"] = f["batch"] * f["oh"] * f["ow"]
    return f


@pytest.mark.parametrize("kind,a_kmajor,b_kmajor", [
    ("matmul", False, False), ("matmul", True, False), ("matmul", False, True),
    ("matmul", True, True), ("conv", False, False), ("conv", False, True),
    ("dwconv", False, False)])
def test_fp8_addresses_are_int8_addresses(kind, a_kmajor, b_kmajor):
    """Storage rule: every address formula of an FP8 operand is the INT8
    one (element size 1)."""
    rng = np.random.default_rng(SEED_FP8 + 1)
    f = _fields(kind, rng, a_kmajor, b_kmajor)
    a_fp, b_fp = fp.array_index(f, kind, 1)
    a_int, b_int = nh_numerics.operand_index(f, kind)
    a_int = np.asarray(a_int)[:f["m"]]
    assert np.array_equal(np.asarray(a_fp)[:f["m"]].reshape(a_int.shape), a_int)
    assert np.array_equal(np.asarray(b_fp).reshape(np.asarray(b_int).shape), b_int)


# ------------------------------------------------------------ FP8 = BF16 on widened operands


def _model(cfg=None):
    model = nh_model.NpuModel(cfg or nh_model.ModelConfig.smallcell())
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    return model


def _fp8_codes(rng, shape, in_fmt, finite=False, spread=None):
    """Random FP8 codes: every code (``finite`` False) or finite codes only
    (``spread``: the exponent field limited to bias +- spread)."""
    codes = rng.integers(0, 256, size=shape).astype(np.uint8)
    if finite or spread is not None:
        ebits, mbits, bias = LAYOUT[in_fmt]
        exp = (codes >> mbits) & ((1 << ebits) - 1)
        if spread is not None:
            exp = np.clip(exp, bias - spread, bias + spread).astype(np.uint8)
        top = (1 << ebits) - 1
        if in_fmt == d.FMT_FP8E5M2:
            exp = np.where(exp == top, top - 1, exp).astype(np.uint8)
        codes = ((codes & 0x80) | (exp << mbits) | (codes & ((1 << mbits) - 1))).astype(np.uint8)
        if in_fmt == d.FMT_FP8E4M3:
            codes = np.where((codes & 0x7F) == 0x7F, codes ^ 0x01, codes).astype(np.uint8)
    return codes


# Special codes per format: NaN, -NaN, -0, the largest finite value, the
# smallest subnormal and (E5M2) both infinities.
SPECIALS = {d.FMT_FP8E4M3: [0x7F, 0xFF, 0x80, 0x7E, 0xFE, 0x01, 0x87],
            d.FMT_FP8E5M2: [0x7E, 0xFD, 0x80, 0x7B, 0x7C, 0xFC, 0x01, 0x83]}


def _sprinkle(rng, codes, in_fmt, count):
    """``codes`` with ``count`` random positions set to special codes."""
    codes = codes.copy()
    flat = codes.reshape(-1)
    pos = rng.choice(flat.size, size=min(count, flat.size), replace=False)
    flat[pos] = rng.choice(SPECIALS[in_fmt], size=pos.size)
    return codes


def _stride(nbytes):
    return -(-nbytes // 8) * 8


def _place_matmul(model, a, b, elem, a_kmajor, b_kmajor, addr):
    """A [M][K] and B [K][N] element arrays (uint8 codes or uint16 BF16)
    stored in the layouts; returns (a_stride, b_stride)."""
    m, k = a.shape
    n = b.shape[1]
    dtype = "<u2" if elem == 2 else np.uint8
    a_img = a.T if a_kmajor else a
    b_img = b if b_kmajor else b.T
    strides = []
    for img, base in ((a_img, addr["a"]), (b_img, addr["b"])):
        st = _stride(elem * img.shape[1])
        buf = np.zeros((img.shape[0], st // elem), dtype=dtype)
        buf[:, :img.shape[1]] = img
        model.spad_write(base, np.ascontiguousarray(buf).astype(dtype).tobytes())
        strides.append(st)
    return strides


ADDR = {"a": 0x0000, "b": 0x1000, "p": 0x2000, "c": 0x2400}


def _run_matmul(in_fmt, a, b, out_fmt, a_kmajor, b_kmajor, bias_bits, scale_bits, clip=None,
                out_zp=0, out_signed=True, extra=None):
    """One MATMUL through the model; returns (status, stored bytes [M, row])."""
    model = _model()
    elem = 2 if in_fmt == d.FMT_BF16 else 1
    a_st, b_st = _place_matmul(model, a, b, elem, a_kmajor, b_kmajor, ADDR)
    m, n, k = a.shape[0], b.shape[1], a.shape[1]
    model.spad_write(ADDR["p"], _records(n, bias_bits, scale_bits))
    size = {"int8": 1, "bf16": 2, "int32": 4, "fp32": 4}[out_fmt]
    c_st = _stride(size * n)
    desc = d.matmul(1, ADDR["a"], ADDR["b"], ADDR["c"], ADDR["p"], m, n, k, a_st, b_st, c_st,
                    a_signed=False, b_signed=False, a_kmajor=a_kmajor, b_kmajor=b_kmajor,
                    in_fmt=in_fmt, out_fmt=out_fmt, bias=True, clip=clip, out_zp=out_zp,
                    out_signed=out_signed, **(extra or {}))
    _run(model, [desc])
    out = np.frombuffer(bytes(model.spad_read(ADDR["c"], m * c_st)), np.uint8).reshape(m, c_st)
    return model.log[-2].status, out[:, :size * n].copy(), model


def _f32_words(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


@pytest.mark.parametrize("name", sorted(FMTS))
@pytest.mark.parametrize("layout", [(False, False), (True, False), (False, True), (True, True)])
def test_fp8_matmul_equals_bf16_on_widened(name, layout):
    """The definition: an FP8 MATMUL's output is the BF16 MATMUL's output on
    A and B widened to BF16, bit for bit, over codes drawn from all 256
    (NaN, infinities, subnormals, zeros included) and every output format."""
    in_fmt = FMTS[name]
    a_kmajor, b_kmajor = layout
    rng = np.random.default_rng(SEED_FP8 + 10 + 2 * a_kmajor + b_kmajor + 4 * in_fmt)
    for trial, out_fmt in enumerate(OUT_FMTS):
        m, n, k = (int(v) for v in rng.integers(1, 14, size=3))
        # Every code in half of the trials; finite codes with a few special
        # ones in the others (so that not every sum is a NaN).
        a = _fp8_codes(rng, (m, k), in_fmt, finite=trial % 2 == 0)
        b = _fp8_codes(rng, (k, n), in_fmt, finite=trial % 2 == 0)
        if trial % 2 == 0:
            a = _sprinkle(rng, a, in_fmt, 3)
        bias = _f32_words(rng.normal(size=n) * 4)
        scale = _f32_words(np.exp2(rng.integers(-4, 3, size=n)) * rng.uniform(0.5, 1.5, n))
        clip = (-90, 100) if out_fmt == "int8" and trial % 2 else None
        st8, out8, model8 = _run_matmul(in_fmt, a, b, out_fmt, a_kmajor, b_kmajor, bias, scale,
                                        clip=clip, out_zp=3)
        wa, wb = fp.fp8_to_bf16(a, in_fmt), fp.fp8_to_bf16(b, in_fmt)
        st16, out16, _ = _run_matmul(d.FMT_BF16, wa, wb, out_fmt, a_kmajor, b_kmajor, bias,
                                     scale, clip=clip, out_zp=3)
        assert st8 == st16 == d.ST_OK
        assert not model8.faults.events
        assert np.array_equal(out8, out16), (out_fmt, m, n, k)


def _conv_images(x, wt, c_pitch_elems, dtype):
    """Padded-free NHWC input image at a pixel pitch and [N][taps][pitch]
    weight image (B row-major) as bytes."""
    batch, h, w, c = x.shape
    img = np.zeros((batch, h, w, c_pitch_elems), dtype=dtype)
    img[..., :c] = x
    n, kh, kw, _ = wt.shape
    wimg = np.zeros((n, kh * kw, c_pitch_elems), dtype=dtype)
    wimg[..., :c] = wt.reshape(n, kh * kw, c)
    return img.astype(dtype).tobytes(), wimg.astype(dtype).tobytes()


@pytest.mark.parametrize("name", sorted(FMTS))
def test_fp8_conv_dwconv_equal_bf16_on_widened(name):
    """CONV (stride, dilation) and DWCONV: FP8 against BF16 on the widened
    input and weights, bit for bit; the FP8 pixel pitch is C bytes rounded
    to 8, the BF16 one 2C."""
    in_fmt = FMTS[name]
    rng = np.random.default_rng(SEED_FP8 + 30 + in_fmt)
    batch, h, w, c, n, kh, kw = 2, 6, 5, 5, 3, 3, 2
    sh, sw, dh, dw = 1, 2, 2, 1
    oh = (h - (kh - 1) * dh - 1) // sh + 1
    ow = (w - (kw - 1) * dw - 1) // sw + 1
    x = _sprinkle(rng, _fp8_codes(rng, (batch, h, w, c), in_fmt, finite=True), in_fmt, 6)
    wt = _sprinkle(rng, _fp8_codes(rng, (n, kh, kw, c), in_fmt, finite=True), in_fmt, 2)
    dwt = _sprinkle(rng, _fp8_codes(rng, (kh, kw, c), in_fmt, finite=True), in_fmt, 2)
    bias = _f32_words(rng.normal(size=max(n, c)))
    scale = _f32_words(np.full(max(n, c), 0.75))
    outs = {}
    for fmt, elem, xs, ws, dws in (
            (in_fmt, 1, x, wt, dwt),
            (d.FMT_BF16, 2, fp.fp8_to_bf16(x, in_fmt), fp.fp8_to_bf16(wt, in_fmt),
             fp.fp8_to_bf16(dwt, in_fmt))):
        dtype = np.uint8 if elem == 1 else "<u2"
        pitch = _stride(elem * c)
        a_bytes, b_bytes = _conv_images(xs, ws, pitch // elem, dtype)
        model = _model()
        model.spad_write(0x0000, a_bytes)
        model.spad_write(0x1000, b_bytes)
        dimg = np.zeros((kh * kw, _stride(elem * c) // elem), dtype=dtype)
        dimg[:, :c] = dws.reshape(kh * kw, c)
        model.spad_write(0x1800, dimg.astype(dtype).tobytes())
        model.spad_write(0x2000, _records(max(n, c), bias, scale))
        a_stride = w * pitch
        common = dict(batch=batch, oh=oh, ow=ow, kh=kh, kw=kw, a_stride=a_stride,
                      img_stride=h * a_stride, c_pitch=pitch, sh=sh, sw=sw, dh=dh, dw=dw,
                      a_signed=False, b_signed=False, in_fmt=fmt, bias=True)
        conv = d.conv(1, 0, 0x1000, 0x2400, 0x2000, n=n, cin=c, b_stride=kh * kw * pitch,
                      c_stride=16, out_fmt="fp32", **common)
        dwc = d.dwconv(1, 0, 0x1800, 0x3000, 0x2000, ch=c, b_stride=_stride(elem * c),
                       c_stride=16, out_fmt="bf16", **common)
        _run(model, [conv, dwc])
        assert [e.status for e in model.log if e.op in ("CONV", "DWCONV")] == [d.ST_OK] * 2
        rows = batch * oh * ow
        outs[elem] = (bytes(model.spad_read(0x2400, 16 * rows)),
                      bytes(model.spad_read(0x3000, 16 * rows)))
    for got, want in zip(outs[1], outs[2]):
        assert got == want, (np.frombuffer(got, np.uint8).reshape(-1, 16)[:3],
                             np.frombuffer(want, np.uint8).reshape(-1, 16)[:3])


# ------------------------------------------------------------ independent reference


def _f64(codes, in_fmt):
    """float64 values of FP8 codes through ml_dtypes (not the model's path)."""
    return np.asarray(codes, np.uint8).view(DTYPES[in_fmt]).astype(np.float64)


def _f64_reference(fa, fb, bias_words, scale_words):
    """(float64 v, bound) of a MATMUL with FP32 output: ``fa`` [M, K] and
    ``fb`` [K, N] float64 operands. The products of two FP8 values are
    exact in FP32 (at most 8 significant bits, magnitudes from 2^-32 to
    2^32), so each partial sum of ceil(K/2) terms errs by at most gamma(n)
    times the sum of its absolute terms (n = ceil(K/2) + 1 roundings with
    E + O), then one rounding of the bias add and one of the scale."""
    k = fa.shape[1]
    s = fp.to_f64(np.asarray(scale_words, np.uint32))[None, :]
    bias64 = fp.to_f64(np.asarray(bias_words, np.uint32))[None, :]
    ref = (fa @ fb + bias64) * s
    terms = np.abs(fa) @ np.abs(fb)
    nterm = (k + 1) // 2 + 1
    gamma = nterm * U / (1 - nterm * U)
    bound = (gamma * terms + U * (terms + np.abs(bias64))) * np.abs(s) + U * np.abs(ref)
    return ref, bound * 1.0001 + 2.0**-120


@pytest.mark.parametrize("name", sorted(FMTS))
def test_fp8_matmul_against_float64(name):
    """Random finite FP8 operands, FP32 output: within the error bound of
    the even/odd order (``_f64_reference``) around float64 NumPy on the
    operands widened by ml_dtypes."""
    in_fmt = FMTS[name]
    rng = np.random.default_rng(SEED_FP8 + 40 + in_fmt)
    for trial in range(4):
        m, n = (int(v) for v in rng.integers(1, 12, size=2))
        k = int(rng.integers(1, 200))
        a = _fp8_codes(rng, (m, k), in_fmt, finite=True, spread=5 if trial % 2 else None)
        b = _fp8_codes(rng, (k, n), in_fmt, finite=True, spread=5)
        bias = _f32_words(rng.normal(size=n))
        scale = _f32_words(np.exp2(rng.integers(-3, 3, size=n)))
        status, out, _ = _run_matmul(in_fmt, a, b, "fp32", trial % 2 == 1, trial >= 2, bias,
                                     scale)
        assert status == d.ST_OK
        got = fp.to_f64(out.copy().view("<u4"))
        ref, bound = _f64_reference(_f64(a, in_fmt), _f64(b, in_fmt), bias, scale)
        assert np.all(np.isfinite(got))
        assert np.all(np.abs(got - ref) <= bound), (m, n, k)


@pytest.mark.parametrize("name", sorted(FMTS))
def test_float64_bound_rejects_flushed_subnormals(name):
    """The float64 bound is tight enough to see a widening that flushed FP8
    subnormals to zero (the BF16 DAZ applied to the FP8 code): a K = 3 row
    of the smallest subnormal times 1.0 is 3 * 2^-9 (E4M3) or 3 * 2^-16
    (E5M2), and zero lies outside its bound; the model's result lies inside."""
    in_fmt = FMTS[name]
    one = 0x38 if in_fmt == d.FMT_FP8E4M3 else 0x3C
    a = np.full((1, 3), 0x01, np.uint8)
    b = np.full((3, 1), one, np.uint8)
    bias, scale = _f32_words([0.0]), _f32_words([1.0])
    status, out, _ = _run_matmul(in_fmt, a, b, "fp32", False, False, bias, scale)
    got = float(fp.to_f64(out.copy().view("<u4"))[0, 0])
    ref, bound = _f64_reference(_f64(a, in_fmt), _f64(b, in_fmt), bias, scale)
    assert status == d.ST_OK and abs(got - ref[0, 0]) <= bound[0, 0]
    assert ref[0, 0] == 3 * (2.0**-9 if in_fmt == d.FMT_FP8E4M3 else 2.0**-16)
    assert abs(0.0 - ref[0, 0]) > bound[0, 0]


# ------------------------------------------------------------ special values


def _widened_fraction_ref(a_codes, b_codes, in_fmt, bias_word, scale_word):
    """FP32 ``v`` of one output by the rules on exact fractions: widen each
    code by the format definition, products fl, E over even k and O over
    odd k from +0, fl(E + O), + bias, * scale (``ref_binary`` of the BF16
    tests), independent of the model."""
    e = o = 0
    for kk, (ac, bc) in enumerate(zip(a_codes, b_codes)):
        wa = bf16_of(*decode_fp8(int(ac), in_fmt)) << 16
        wb = bf16_of(*decode_fp8(int(bc), in_fmt)) << 16
        p = ref_binary("mul", wa, wb)
        if kk % 2 == 0:
            e = ref_binary("add", e, p)
        else:
            o = ref_binary("add", o, p)
    acc = ref_binary("add", e, o)
    acc = ref_binary("add", acc, bias_word)
    return ref_binary("mul", acc, scale_word)


SPECIAL_ROWS = {
    d.FMT_FP8E4M3: [
        (0x00, 0x00),  # +0
        (0x80, 0x80),  # -0 products into +0 partial sums
        (0x7F, 0x38),  # NaN
        (0xFF, 0x00),  # -NaN
        (0x7E, 0x7E),  # 448, 448: the largest finite value
        (0xFE, 0x7E),  # -448, 448
        (0x01, 0x07),  # subnormals 2^-9, 7 * 2^-9
        (0x81, 0x08),  # -2^-9, smallest normal 2^-6
        (0x38, 0xB8),  # 1 - 1 = +0
    ],
    d.FMT_FP8E5M2: [
        (0x00, 0x80),  # +0, -0
        (0x7C, 0x3C),  # +inf, 1
        (0x7C, 0xFC),  # +inf, -inf: NaN at E + O with the other column
        (0xFC, 0x00),  # -inf, +0: inf * 0 invalid (NaN)
        (0x7D, 0x3C),  # NaN
        (0xFE, 0x3C),  # -NaN
        (0x7B, 0x7B),  # 57344, 57344
        (0x01, 0x03),  # subnormals 2^-16, 3 * 2^-16
        (0x83, 0x04),  # -3 * 2^-16, smallest normal 2^-14
    ],
}
# B columns of K = 2: (b0, b1) per column; 1.0 is 0x38 (E4M3) or 0x3C (E5M2).
SPECIAL_COLS = {
    d.FMT_FP8E4M3: [(0x38, 0x38), (0x00, 0x38), (0x38, 0xB8), (0x01, 0x01)],
    d.FMT_FP8E5M2: [(0x3C, 0x3C), (0x00, 0x3C), (0x3C, 0xBC), (0x01, 0x01)],
}


@pytest.mark.parametrize("name", sorted(FMTS))
@pytest.mark.parametrize("out_fmt", ["fp32", "bf16"])
def test_fp8_special_values(name, out_fmt):
    """NaN (both signs), E5M2 infinities, the largest finite value,
    subnormals and -0 through a K = 2 MATMUL with biases -0, +inf, NaN, 1
    and a -1 scale column, against the fraction evaluation of the rules."""
    in_fmt = FMTS[name]
    rows, cols = SPECIAL_ROWS[in_fmt], SPECIAL_COLS[in_fmt]
    a = np.array(rows, np.uint8)
    b = np.array(cols, np.uint8).T.copy()  # [K][N]
    bias = np.array([0x80000000, 0x7F800000, 0x7FC00000, bits(1.0)], np.uint32)
    scale = np.array([bits(1.0), bits(1.0), bits(-1.0), bits(2.0**-3)], np.uint32)
    for bias_words in (np.zeros(4, np.uint32), bias):
        status, out, _ = _run_matmul(in_fmt, a, b, out_fmt, False, False, bias_words, scale)
        assert status == d.ST_OK
        for i, (a0, a1) in enumerate(rows):
            for j, (b0, b1) in enumerate(cols):
                v = _widened_fraction_ref((a0, a1), (b0, b1), in_fmt, int(bias_words[j]),
                                          int(scale[j]))
                if out_fmt == "fp32":
                    got = int(out[i].view("<u4")[j])
                    want = v
                else:
                    got = int(out[i].view("<u2")[j])
                    want = int(fp.fp32_to_bf16(v))
                assert got == want, (hex(a0), hex(a1), j, hex(got), hex(want))


# ------------------------------------------------------------ descriptor checks


def _err_run(**kw):
    """A small FP8 MATMUL (M 1, N 1, K 2) with the fields ``kw``; returns the
    command's status and the DESC events' info."""
    model = _model()
    model.spad_write(0x200, _records(1, [0], [bits(1.0)]))
    args = dict(a_signed=False, b_signed=False, in_fmt=d.FMT_FP8E4M3, out_fmt="fp32")
    args.update(kw)
    _run(model, [d.matmul(1, 0, 0x100, 0x400, 0x200, 1, 1, 2, 16, 16, 8, **args)])
    return model.log[-2].status, [e.info for e in model.faults.events if e.src == d.FLT_DESC]


@pytest.mark.parametrize("name", sorted(FMTS))
def test_fp8_descriptor_errors(name):
    """Rule 4: A_ZP, A_SIGNED or B_SIGNED nonzero is a descriptor error
    with check bit 4, SPARSE with check bit 5; the legal descriptor runs."""
    in_fmt = FMTS[name]
    assert _err_run(in_fmt=in_fmt) == (d.ST_OK, [])
    for kw in ({"a_zp": 1}, {"a_zp": 0x80}, {"a_signed": True}, {"b_signed": True}):
        assert _err_run(in_fmt=in_fmt, **kw) == (d.ST_DESC_ERR, [nh_checks.CHK_IN_FMT]), kw
    assert _err_run(in_fmt=in_fmt, sparse=True) == (d.ST_DESC_ERR, [nh_checks.CHK_SPARSE])


@pytest.mark.parametrize("code", range(5, 16))
def test_reserved_in_fmt_codes(code):
    assert _err_run(in_fmt=code) == (d.ST_DESC_ERR, [nh_checks.CHK_IN_FMT])


@pytest.mark.parametrize("name", sorted(FMTS))
def test_fp8_record_zero_point(name):
    """A nonzero B zero point in a record of the second column block: the
    first block's columns are written, DESC_ERR with check bit 4."""
    in_fmt = FMTS[name]
    model = _model()
    cols = model.cfg.array_cols
    n, m, k = 2 * cols, 2, 4
    rng = np.random.default_rng(SEED_FP8 + 60)
    a = _fp8_codes(rng, (m, k), in_fmt, finite=True)
    b = _fp8_codes(rng, (k, n), in_fmt, finite=True)
    a_st, b_st = _place_matmul(model, a, b, 1, False, False, ADDR)
    recs = bytearray(_records(n, [0] * n, [bits(1.0)] * n))
    recs[16 * (cols + 1) + 9] = 0x01
    model.spad_write(ADDR["p"], bytes(recs))
    c_st = 4 * n
    model.spad_write(ADDR["c"], bytes([0xA5] * (m * c_st)))
    _run(model, [d.matmul(1, ADDR["a"], ADDR["b"], ADDR["c"], ADDR["p"], m, n, k, a_st, b_st,
                          c_st, a_signed=False, b_signed=False, in_fmt=in_fmt, out_fmt="fp32",
                          bias=False)])
    assert model.log[-2].status == d.ST_DESC_ERR
    assert [(e.src, e.info) for e in model.faults.events] == [(d.FLT_DESC, nh_checks.CHK_IN_FMT)]
    out = np.frombuffer(bytes(model.spad_read(ADDR["c"], m * c_st)), np.uint8).reshape(m, c_st)
    assert np.all(out[:, 4 * cols:] == 0xA5)
    ok, ref, _ = _run_matmul(in_fmt, a, b, "fp32", False, False, [0] * n, [bits(1.0)] * n,
                             extra=None)
    assert ok == d.ST_OK
    assert np.array_equal(out[:, :4 * cols], ref[:, :4 * cols])


@pytest.mark.parametrize("name", sorted(FMTS))
def test_fp8_refusals_of_bf16(name):
    """What BF16 refuses, FP8 refuses: GROUPED (and so ACC_C, A_GKMAJOR,
    B_GSTRIDE), a nibble-plane A, K above 32767; C_PITCH counts one byte per
    element."""
    in_fmt = FMTS[name]
    for fmt in (d.FMT_BF16, in_fmt):
        st, info = _err_run(in_fmt=fmt, grouped=True, group_k=2)
        assert st == d.ST_DESC_ERR, fmt
        # A nibble-plane A (operand sequencer page, check bit 10); the same
        # descriptor with INT8 input is legal.
        assert _err_run(in_fmt=fmt, a_plane="hi")[0] == d.ST_DESC_ERR, fmt
    assert _err_run(in_fmt=d.FMT_INT8, a_plane="hi") == (d.ST_OK, [])
    for k, want in ((32767, 0), (32768, nh_checks.CHK_IN_FMT)):
        desc = d.matmul(1, 0, 0x100, 0x400, 0x200, 1, 1, k, 32768, 32768, 8, a_signed=False,
                        b_signed=False, in_fmt=in_fmt, out_fmt="fp32")
        words = list(struct.unpack("<16I", desc))
        assert nh_checks.array_check_bits(d.decode(desc), words, d.OP_MATMUL) == want, k
    # C_PITCH: at least C bytes with FP8 (2C with BF16).
    for fmt, pitch, want in ((in_fmt, 8, 0), (d.FMT_BF16, 8, nh_checks.CHK_PITCH),
                             (d.FMT_BF16, 16, 0)):
        desc = d.conv(1, 0, 0x800, 0x1000, 0x1800, n=2, cin=8, batch=1, oh=1, ow=1, kh=1, kw=1,
                      a_stride=16, b_stride=16, c_stride=8, img_stride=16, c_pitch=pitch,
                      a_signed=False, b_signed=False, in_fmt=fmt, out_fmt="fp32")
        words = list(struct.unpack("<16I", desc))
        assert nh_checks.array_check_bits(d.decode(desc), words, d.OP_CONV) == want, (fmt, pitch)
