"""Self-tests of the model's FP8 output conversion (``nh_fp.fp32_to_fp8``).

The FP8 output formats (OCP 8-bit floating point, E4M3 and E5M2) store the
FP32 value ``v`` of the floating-point output path rounded to nearest, ties
to even, directly from FP32 (no intermediate BF16 rounding), with subnormal
results, a signed zero below half the smallest subnormal (exactly half to
zero), saturation to the largest finite value of the sign for every value
that would round above it and for the infinities, and 0x7F for every NaN.

The model's conversion works on the FP32 fields with integer arithmetic.
The reference here is an independent formulation: the 256 codes of each
format decoded by the format definition to exact values, and the nearest
code chosen by exact comparison with the midpoints between neighbouring
values (a tie to the code with an even mantissa). They are compared over:

* every FP32 upper half (sign, exponent and the top seven mantissa bits)
  with low halves that set the guard and sticky positions in every way
  that can decide a rounding of either format (the guard bit of every FP8
  rounding lies in the upper half, so this covers every decision class);
* every FP8 value, every midpoint and the FP32 neighbours of both;
* random FP32 bit patterns;
* the directed boundaries of both formats: ties to even among normals and
  subnormals, half the smallest subnormal, the subnormal/normal border,
  the largest finite value and the saturation threshold, infinities, NaNs
  of every sign and payload, signed zeros, FP32 subnormals, and a value
  that a rounding through BF16 would round differently.

ml_dtypes' own casts are a third opinion where they are defined as the
rules are (finite results): its E4M3 cast turns overflow into NaN and its
E5M2 cast into infinity, which the model must not do.

Through the model (Descriptors, jobs and numerics, "FP8 outputs"):

* the encoding: OUT_F8 (header ``w1`` bit 7) with OUT_FMT 0 (E4M3) or 1
  (E5M2), for ARRAY and VEC descriptors, and the decoded format;
* MATMUL from every IN_FMT (INT8, INT4 weights, BF16, both FP8 formats),
  CONV and DWCONV: the FP8 output equals the table conversion of the FP32
  output of the same command, element for element, with C_TRANS too, and
  OUT_ZP, OUT_SIGNED, the clip and FP_PATH change nothing;
* every VEC operation with an output stage: the FP8 output equals the
  table conversion of the same VEC's FP32 output, row-major and
  transposed;
* the descriptor errors: OUT_F8 with OUT_FMT 2 or 3 (ARRAY: check bit 6;
  VEC), OUT_F8 on REQUANT and on the attention VEC operations, and OUT_F8
  on every other opcode (a reserved header bit, the command processor's
  static check).
"""

import dataclasses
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
from model import nh_vec as v  # noqa: E402
from model import nh_vec_att as att  # noqa: E402
from model.test_fp import _records, _run  # noqa: E402
from model.test_fp8_model import _fp8_codes, _sprinkle, decode_fp8  # noqa: E402
from model.test_vec import image_words, put  # noqa: E402
from model.test_vec import run as vec_run  # noqa: E402

SEED_FP8_OUT = 0xF80
FMTS = ("e4m3", "e5m2")
IN_CODE = {"e4m3": d.FMT_FP8E4M3, "e5m2": d.FMT_FP8E5M2}
DTYPES = {"e4m3": ml_dtypes.float8_e4m3fn, "e5m2": ml_dtypes.float8_e5m2}
# Largest finite magnitude and smallest subnormal of the rule sheet.
MAX_FINITE = {"e4m3": 448.0, "e5m2": 57344.0}
MIN_SUB = {"e4m3": 2.0**-9, "e5m2": 2.0**-16}


# ------------------------------------------------------------ independent reference


def _code_table(fmt):
    """(values, codes): the finite non-negative values of the format in
    ascending order (float64, exact) and their codes, from the format
    definition."""
    pairs = []
    for code in range(0x80):
        value, _ = decode_fp8(code, IN_CODE[fmt])
        if value is None or isinstance(value, str):
            continue  # NaN and infinity codes
        pairs.append((value, code))
    pairs.sort()
    values = np.array([float(v) for v, _ in pairs])
    assert all(Fraction(float(v)) == v for v, _ in pairs)  # exact in float64
    assert np.all(np.diff(values) > 0)
    return values, np.array([c for _, c in pairs], dtype=np.int64)


TABLES = {fmt: _code_table(fmt) for fmt in FMTS}


def table_fp8(bits, fmt):
    """FP8 codes of FP32 bits by the table: the exact FP32 value (FP32
    subnormals at their own value), the nearest finite code by comparison
    with the midpoint of the two neighbouring values (a tie to the even
    mantissa), every magnitude at or above the largest finite value to that
    value, the sign bit copied, NaN 0x7F."""
    values, codes = TABLES[fmt]
    bits = np.asarray(bits, dtype=np.uint32)
    neg = (bits >> 31) == 1
    with np.errstate(invalid="ignore"):
        x = bits.view(np.float32).astype(np.float64)
        mag = np.abs(x)
        nan = np.isnan(x)
        mag = np.where(nan, 0.0, mag)
        top = mag >= values[-1]
        clipped = np.minimum(mag, values[-1])
    lo = np.clip(np.searchsorted(values, clipped, side="right") - 1, 0, values.size - 2)
    hi = lo + 1
    mid = (values[lo] + values[hi]) / 2  # exact: one more bit than the format
    pick_hi = (clipped > mid) | ((clipped == mid) & (codes[hi] % 2 == 0))
    out = np.where(pick_hi, codes[hi], codes[lo])
    out = np.where(clipped == values[lo], codes[lo], out)
    out = np.where(top, codes[-1], out)
    out = out | np.where(neg, 0x80, 0)
    return np.where(nan, 0x7F, out).astype(np.uint8)


def _f32_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def _value(code, fmt):
    """float64 value of an output code (None for NaN)."""
    value, sign = decode_fp8(int(code), IN_CODE[fmt])
    if value is None:
        return None
    if value == 0:
        return -0.0 if sign else 0.0
    return float(value)


# ------------------------------------------------------------ the reference itself


@pytest.mark.parametrize("fmt", FMTS)
def test_table_reference_on_codes(fmt):
    """The table maps every finite code's own value to that code, and the
    rule sheet's figures hold: the largest finite value, the smallest
    subnormal, 2^M subnormals per sign (zero included)."""
    values, codes = TABLES[fmt]
    assert values[-1] == MAX_FINITE[fmt] and values[1] == MIN_SUB[fmt]
    mbits = 3 if fmt == "e4m3" else 2
    assert np.count_nonzero(values < values[1] * (1 << mbits)) == 1 << mbits
    for sign in (0.0, -0.0):
        got = table_fp8(_f32_bits(np.copysign(values, sign)), fmt)
        want = codes | (0x80 if np.signbit(sign) else 0)
        assert np.array_equal(got, want)


# ------------------------------------------------------------ model against the table


def _low_halves(rng):
    """Low halves of FP32 patterns: zero, the bits next to the upper half
    (a sticky bit alone, the guard of a rounding at bit 16), all ones, and
    random ones."""
    fixed = [0x0000, 0x0001, 0x7FFF, 0x8000, 0x8001, 0xFFFF, 0x4000, 0xC000]
    return np.array(fixed + list(rng.integers(0, 1 << 16, size=4)), dtype=np.uint32)


@pytest.mark.parametrize("fmt", FMTS)
def test_every_upper_half(fmt):
    """Every FP32 upper half with the low halves of ``_low_halves``: the
    model equals the table."""
    rng = np.random.default_rng(SEED_FP8_OUT + 1)
    upper = np.arange(1 << 16, dtype=np.uint32) << 16
    bits = (upper[:, None] | _low_halves(rng)[None, :]).reshape(-1)
    got = fp.fp32_to_fp8(bits, fmt)
    want = table_fp8(bits, fmt)
    bad = np.flatnonzero(got != want)
    assert bad.size == 0, [(hex(int(bits[i])), hex(int(got[i])), hex(int(want[i])))
                           for i in bad[:8]]


@pytest.mark.parametrize("fmt", FMTS)
def test_values_and_midpoints(fmt):
    """Every finite value, every midpoint between neighbours, the midpoint
    above the largest finite value (the saturation threshold of a rounding
    with an unbounded exponent) and each of their FP32 neighbours, both
    signs: the model equals the table, and the midpoints round to the even
    code."""
    values, codes = TABLES[fmt]
    step = values[-1] - values[-2]
    mids = np.concatenate([(values[:-1] + values[1:]) / 2, [values[-1] + step / 2]])
    pts = np.concatenate([values, mids]).astype(np.float32)
    assert np.array_equal(pts.astype(np.float64), np.concatenate([values, mids]))  # exact
    near = np.concatenate([pts, np.nextafter(pts, np.float32(np.inf)),
                           np.nextafter(pts, np.float32(0))])
    near = np.concatenate([near, -near])
    bits = near.view(np.uint32)
    assert np.array_equal(fp.fp32_to_fp8(bits, fmt), table_fp8(bits, fmt))
    # The ties themselves: to the even code of the two neighbours.
    tie = fp.fp32_to_fp8(_f32_bits(mids[:-1]), fmt).astype(np.int64)
    assert np.all(tie % 2 == 0)
    assert np.all((tie == codes[:-1]) | (tie == codes[1:]))


@pytest.mark.parametrize("fmt", FMTS)
def test_random_patterns(fmt):
    """Random FP32 bit patterns (every exponent), and random values around
    the format's range."""
    rng = np.random.default_rng(SEED_FP8_OUT + 2)
    bits = rng.integers(0, 1 << 32, size=1 << 20, dtype=np.uint64).astype(np.uint32)
    assert np.array_equal(fp.fp32_to_fp8(bits, fmt), table_fp8(bits, fmt))
    lo, hi = np.log2(MIN_SUB[fmt]) - 3, np.log2(MAX_FINITE[fmt]) + 2
    vals = np.exp2(rng.uniform(lo, hi, size=1 << 18)) * rng.choice([-1.0, 1.0], size=1 << 18)
    bits = _f32_bits(vals)
    assert np.array_equal(fp.fp32_to_fp8(bits, fmt), table_fp8(bits, fmt))


@pytest.mark.parametrize("fmt", FMTS)
def test_monotonic(fmt):
    """Over the ascending non-negative FP32 values below infinity, in steps,
    the converted value never decreases."""
    bits = np.arange(0, 0x7F800000, 1021, dtype=np.uint32)
    codes = fp.fp32_to_fp8(bits, fmt)
    assert np.all(codes < 0x80)
    vals = np.array([_value(c, fmt) for c in range(0x7F)] + [np.nan], dtype=np.float64)
    seq = vals[codes]
    assert not np.any(np.isnan(seq)) and np.all(np.diff(seq) >= 0)


# ------------------------------------------------------------ directed boundaries


def _one(x, fmt):
    return int(fp.fp32_to_fp8(_f32_bits([x]), fmt)[0])


def _bits_one(b, fmt):
    return int(fp.fp32_to_fp8(np.array([b], dtype=np.uint32), fmt)[0])


def test_e4m3_boundaries():
    f = "e4m3"
    # Ones and the ties among normals: 1 + 1/16 between 1 (0x38) and
    # 1.125 (0x39) to even 0x38; 1 + 3/16 to even 0x3A.
    assert _one(1.0, f) == 0x38 and _one(-1.0, f) == 0xB8
    assert _one(1 + 2**-4, f) == 0x38
    assert _one(1 + 3 * 2**-4, f) == 0x3A
    assert _one(np.nextafter(np.float32(1 + 2**-4), np.float32(2)), f) == 0x39
    # No double rounding: 1 + 2^-4 + 2^-20 is above the tie (0x39), but
    # its BF16 rounding is the tie itself, which would give 0x38.
    x = 1 + 2**-4 + 2**-20
    assert _one(x, f) == 0x39
    assert int(fp.fp32_to_bf16(_f32_bits([x]))[0]) == 0x3F88  # the BF16 tie
    # Subnormals: 2^-9 (0x01) .. 7 * 2^-9 (0x07); the smallest normal 2^-6.
    assert _one(2.0**-9, f) == 0x01 and _one(7 * 2.0**-9, f) == 0x07
    assert _one(2.0**-6, f) == 0x08
    assert _one(1.5 * 2.0**-9, f) == 0x02  # tie between 0x01 and 0x02 to even
    assert _one(2.5 * 2.0**-9, f) == 0x02  # tie between 0x02 and 0x03 to even
    assert _one(7.5 * 2.0**-9, f) == 0x08  # tie at the subnormal/normal border
    assert _one(np.nextafter(np.float32(7.5 * 2.0**-9), np.float32(0)), f) == 0x07
    # Half the smallest subnormal: a tie between 0 and 0x01 to zero; just
    # above it the smallest subnormal; below it signed zeros.
    assert _one(2.0**-10, f) == 0x00 and _one(-(2.0**-10), f) == 0x80
    assert _one(np.nextafter(np.float32(2.0**-10), np.float32(1)), f) == 0x01
    assert _one(-np.nextafter(np.float32(2.0**-10), np.float32(1)), f) == 0x81
    assert _one(2.0**-30, f) == 0x00 and _one(-(2.0**-30), f) == 0x80
    # Largest finite 448 (0x7E): 464 is the tie with the first value past
    # it and stays 448; anything larger saturates, infinities too.
    assert _one(448.0, f) == 0x7E and _one(-448.0, f) == 0xFE
    assert _one(464.0, f) == 0x7E and _one(465.0, f) == 0x7E
    assert _one(480.0, f) == 0x7E and _one(1e38, f) == 0x7E and _one(-1e38, f) == 0xFE
    assert _one(416.0 + 16.0, f) == 0x7E  # tie between 416 (0x7D) and 448 to even 0x7E
    assert _one(np.inf, f) == 0x7E and _one(-np.inf, f) == 0xFE


def test_e5m2_boundaries():
    f = "e5m2"
    assert _one(1.0, f) == 0x3C and _one(-1.0, f) == 0xBC
    assert _one(1 + 2**-3, f) == 0x3C  # tie between 1 and 1.25 to even
    assert _one(1 + 3 * 2**-3, f) == 0x3E  # tie between 1.25 and 1.5 to even
    x = 1 + 2**-3 + 2**-20  # above the tie; its BF16 rounding is the tie
    assert _one(x, f) == 0x3D
    assert int(fp.fp32_to_bf16(_f32_bits([x]))[0]) == 0x3F90
    # Subnormals 2^-16 .. 3 * 2^-16, smallest normal 2^-14.
    assert _one(2.0**-16, f) == 0x01 and _one(3 * 2.0**-16, f) == 0x03
    assert _one(2.0**-14, f) == 0x04
    assert _one(1.5 * 2.0**-16, f) == 0x02 and _one(3.5 * 2.0**-16, f) == 0x04
    assert _one(2.0**-17, f) == 0x00 and _one(-(2.0**-17), f) == 0x80
    assert _one(np.nextafter(np.float32(2.0**-17), np.float32(1)), f) == 0x01
    # Largest finite 57344 (0x7B); 61440 is the tie with 65536 (what would
    # be infinity) and stays; larger values and infinities saturate.
    assert _one(57344.0, f) == 0x7B and _one(-57344.0, f) == 0xFB
    assert _one(61440.0, f) == 0x7B and _one(65536.0, f) == 0x7B
    assert _one(1e38, f) == 0x7B and _one(-1e38, f) == 0xFB
    assert _one(np.inf, f) == 0x7B and _one(-np.inf, f) == 0xFB


@pytest.mark.parametrize("fmt", FMTS)
def test_nan_zero_and_fp32_subnormals(fmt):
    """Every NaN (quiet, signalling, either sign, any payload) gives 0x7F;
    +0 and -0 keep their sign; FP32 subnormals round to a zero of their
    sign."""
    for b in (0x7FC00000, 0xFFC00000, 0x7F800001, 0xFF800001, 0x7FFFFFFF, 0xFFFFFFFF,
              0x7FA5A5A5):
        assert _bits_one(b, fmt) == 0x7F, hex(b)
    assert _bits_one(0x00000000, fmt) == 0x00 and _bits_one(0x80000000, fmt) == 0x80
    for b in (0x00000001, 0x007FFFFF, 0x00400000):
        assert _bits_one(b, fmt) == 0x00 and _bits_one(b | 0x80000000, fmt) == 0x80


# ------------------------------------------------------------ ml_dtypes as a third opinion


@pytest.mark.parametrize("fmt", FMTS)
def test_against_ml_dtypes(fmt):
    """Where ml_dtypes' cast gives a finite result the model agrees with it;
    where it gives NaN or infinity from a finite or infinite input (its
    overflow), the model gives the saturated value of the sign."""
    rng = np.random.default_rng(SEED_FP8_OUT + 3)
    lo, hi = np.log2(MIN_SUB[fmt]) - 3, np.log2(MAX_FINITE[fmt]) + 3
    vals = np.exp2(rng.uniform(lo, hi, size=1 << 16)) * rng.choice([-1.0, 1.0], size=1 << 16)
    vals = np.concatenate([vals, [np.inf, -np.inf, 1e30, -1e30]]).astype(np.float32)
    got = fp.fp32_to_fp8(vals.view(np.uint32), fmt)
    ml = vals.astype(DTYPES[fmt])
    ml_f = ml.astype(np.float64)
    finite = np.isfinite(ml_f)
    assert np.array_equal(got[finite], ml.view(np.uint8)[finite])
    over = ~finite
    assert over.sum() > 0
    _, _, _, max_code = fp.FP8_OUT_LAYOUT[fmt]
    want = np.where(np.signbit(vals[over]), 0x80 | max_code, max_code)
    assert np.array_equal(got[over], want)
    # The caution of the rules: ml_dtypes' own overflow.
    big = np.array([1e6], np.float32).astype(DTYPES[fmt]).astype(np.float64)[0]
    assert np.isnan(big) if fmt == "e4m3" else np.isinf(big)


# ------------------------------------------------------------ through the model

IN_FMTS = {"int8": d.FMT_INT8, "int4": d.FMT_INT4, "bf16": d.FMT_BF16, "e4m3": d.FMT_FP8E4M3,
           "e5m2": d.FMT_FP8E5M2}
OUT_CODE = {"e4m3": d.OUT_E4M3, "e5m2": d.OUT_E5M2}


def test_encoding():
    """OUT_F8 is header w1 bit 7; with it OUT_FMT 0 is E4M3 and 1 E5M2; the
    decoded effective format folds it in; without it nothing changes."""
    for fmt, code in (("e4m3", 0), ("e5m2", 1)):
        desc = d.matmul(1, 0, 0, 0, 0, 1, 1, 1, 8, 8, 8, out_fmt=fmt)
        words = d.words_of(desc)
        assert words[1] >> 7 & 1 == 1 and words[1] & ~0x80 == 0
        assert d.get_field(words, d.AR_FLAGS_WORD, d.AR_OUT_FMT) == code
        assert d.decode(desc)["out_fmt"] == OUT_CODE[fmt]
        vd = d.words_of(v.vec(1, "cvt", 1, 8, 0, 8, 0x100, 8, out_fmt=fmt))
        assert vd[1] == 0x80 and d.get_field(vd, d.VEC_CTRL_WORD, d.VEC_OUT_FMT) == code
        assert v.decode_vec(vd)["out_fmt"] == OUT_CODE[fmt]
    for fmt in ("int8", "int32", "bf16", "fp32"):
        words = d.words_of(d.matmul(1, 0, 0, 0, 0, 1, 1, 1, 8, 8, 8, out_fmt=fmt))
        assert words[1] == 0 and d.decode(d.raw(words))["out_fmt"] == d.out_fmt_code(fmt)


def _rand_matmul_operands(rng, in_fmt, m, n, k):
    """A [M][K] and B [K][N] images (uint8 codes, uint16 BF16, int8/INT4
    bytes) and FP32 or INT32 bias words, FP32 scale words that send some
    columns into saturation and some into the subnormals."""
    if in_fmt in (d.FMT_FP8E4M3, d.FMT_FP8E5M2):
        a = _sprinkle(rng, _fp8_codes(rng, (m, k), in_fmt, spread=4), in_fmt, 2)
        b = _fp8_codes(rng, (k, n), in_fmt, spread=4)
    elif in_fmt == d.FMT_BF16:
        a = fp.fp32_to_bf16(_f32_bits(rng.normal(size=(m, k)) * 4))
        b = fp.fp32_to_bf16(_f32_bits(rng.normal(size=(k, n))))
        a[0, 0] = 0x7FC0  # a NaN
        if m > 1:
            a[1, 0] = 0xFF80  # -inf
    else:
        lim = 8 if in_fmt == d.FMT_INT4 else 128
        a = rng.integers(-128, 128, size=(m, k)).astype(np.int8).view(np.uint8)
        b = rng.integers(-lim, lim, size=(k, n)).astype(np.int8).view(np.uint8)
    fp_in = in_fmt in nh_checks.FP_IN_FMTS
    if fp_in:
        bias = _f32_bits(rng.normal(size=n) * 3)
    else:
        bias = rng.integers(-500, 500, size=n).astype(np.int64).astype(np.uint32)
    regime = np.array([1.0, 2.0**12, 2.0**-8, 2.0**-14, 2.0**-20, 2.0**-24,
                       2.0**-3])[np.arange(n) % 7]
    scale = _f32_bits(regime * rng.choice([1.0, -1.0, 0.75], size=n))
    return a, b, bias, scale


def _matmul_model(in_fmt, out_fmt, a, b, bias, scale, extra=None, c_trans=False,
                  a_kmajor=False, b_kmajor=False, kind="matmul"):
    """One MATMUL with K-contiguous images through the model; returns the
    stored output [M, N] bytes (or [M, 4N] FP32 words as uint8) and the
    status."""
    model = nh_model.NpuModel(nh_model.ModelConfig.smallcell())
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    m, k = a.shape
    n = b.shape[1]
    if in_fmt == d.FMT_INT4:
        # [ceil(N/2)][K] bytes: byte k of row p holds channels 2p and 2p+1.
        rows_p = d.pack_int4(b.view(np.int8).astype(np.int64)).T
        b_st = -(-k // 8) * 8
        buf = np.zeros((rows_p.shape[0], b_st), np.uint8)
        buf[:, :k] = rows_p
        model.spad_write(0x1000, buf.tobytes())
        elem = 1
    else:
        elem = 2 if in_fmt == d.FMT_BF16 else 1
        dtype = "<u2" if elem == 2 else np.uint8
        b_img = b if b_kmajor else b.T
        b_st = -(-elem * b_img.shape[1] // 8) * 8
        buf = np.zeros((b_img.shape[0], b_st // elem), dtype)
        buf[:, :b_img.shape[1]] = b_img
        model.spad_write(0x1000, np.ascontiguousarray(buf).tobytes())
    dtype = "<u2" if elem == 2 else np.uint8
    a_img = a.T if a_kmajor else a
    a_st = -(-elem * a_img.shape[1] // 8) * 8
    buf = np.zeros((a_img.shape[0], a_st // elem), dtype)
    buf[:, :a_img.shape[1]] = a_img
    model.spad_write(0x0000, np.ascontiguousarray(buf).tobytes())
    model.spad_write(0x2000, _records(n, bias, scale))
    size = nh_checks.out_elem_bytes(d.out_fmt_code(out_fmt))
    rows, width = (n, m) if c_trans else (m, n)
    c_st = -(-size * width // 8) * 8
    model.spad_write(0x2800, bytes([0xA5]) * (rows * c_st))
    signed = in_fmt in (d.FMT_INT8, d.FMT_INT4)
    desc = d.matmul(1, 0x0000, 0x1000, 0x2800, 0x2000, m, n, k, a_st, b_st, c_st,
                    a_signed=signed, b_signed=signed, in_fmt=in_fmt, out_fmt=out_fmt,
                    bias=True, c_trans=c_trans, a_kmajor=a_kmajor, b_kmajor=b_kmajor,
                    **(extra or {}))
    _run(model, [desc])
    out = np.frombuffer(bytes(model.spad_read(0x2800, rows * c_st)), np.uint8)
    out = out.reshape(rows, c_st)[:, :size * width].copy()
    if c_trans:
        out = out.reshape(n, m, size).transpose(1, 0, 2).reshape(m, n * size)
    return out, model.log[-2].status, model


@pytest.mark.parametrize("in_name", sorted(IN_FMTS))
@pytest.mark.parametrize("fmt", FMTS)
def test_array_fp8_output_is_fp8_of_fp32_output(in_name, fmt):
    """MATMUL from every IN_FMT: the FP8 output is the table conversion of
    the FP32 output of the same command (the same ``v``), element for
    element, in both layouts and with C_TRANS; OUT_ZP, OUT_SIGNED and the
    clip bounds do not change it; FP_PATH changes nothing."""
    in_fmt = IN_FMTS[in_name]
    rng = np.random.default_rng(SEED_FP8_OUT + 20 + in_fmt)
    m, n, k = 7, 11, 9
    a, b, bias, scale = _rand_matmul_operands(rng, in_fmt, m, n, k)
    f32, st32, _ = _matmul_model(in_fmt, "fp32", a, b, bias, scale)
    v32 = f32.view("<u4").reshape(m, n)
    want = table_fp8(v32, fmt)
    assert st32 == d.ST_OK
    got, st, model = _matmul_model(in_fmt, fmt, a, b, bias, scale)
    assert st == d.ST_OK and not model.faults.events
    assert np.array_equal(got, want)
    classes = {"sat": np.any((want & 0x7F) == (0x7E if fmt == "e4m3" else 0x7B)),
               "sub": np.any(((want & 0x7F) >> (3 if fmt == "e4m3" else 2)) == 0)}
    assert all(classes.values()), classes
    ignored = dict(out_zp=-5, out_signed=True, clip=(-3, 7), fp_path=True)
    for extra in (ignored, None):
        got2, st2, _ = _matmul_model(in_fmt, fmt, a, b, bias, scale, extra=extra, c_trans=True)
        assert st2 == d.ST_OK and np.array_equal(got2, want)


@pytest.mark.parametrize("fmt", FMTS)
def test_conv_dwconv_fp8_output(fmt):
    """CONV and DWCONV (FP8 E4M3 inputs and INT8 inputs): the FP8 output is
    the table conversion of the FP32 output, one byte per element at
    ``C + m*C_stride + n``."""
    rng = np.random.default_rng(SEED_FP8_OUT + 40)
    batch, h, w, c, n, kh, kw = 1, 5, 4, 6, 5, 2, 2
    oh, ow = h - kh + 1, w - kw + 1
    for in_fmt in (d.FMT_FP8E4M3, d.FMT_INT8):
        if in_fmt == d.FMT_INT8:
            x = rng.integers(-128, 128, size=(batch, h, w, c)).astype(np.int8).view(np.uint8)
            wt = rng.integers(-128, 128, size=(n, kh, kw, c)).astype(np.int8).view(np.uint8)
            bias = rng.integers(-99, 99, size=max(n, c)).astype(np.int64).astype(np.uint32)
        else:
            x = _fp8_codes(rng, (batch, h, w, c), in_fmt, spread=4)
            wt = _fp8_codes(rng, (n, kh, kw, c), in_fmt, spread=4)
            bias = _f32_bits(rng.normal(size=max(n, c)))
        scale = _f32_bits(np.array([1.0, 2.0**10, 2.0**-12, 0.5, 3.0, 2.0**-20])[:max(n, c)])
        outs = {}
        for out_fmt in ("fp32", fmt):
            model = nh_model.NpuModel(nh_model.ModelConfig.smallcell())
            img = np.zeros((batch, h, w, 8), np.uint8)
            img[..., :c] = x
            model.spad_write(0x0000, img.tobytes())
            wimg = np.zeros((n, kh * kw, 8), np.uint8)
            wimg[..., :c] = wt.reshape(n, kh * kw, c)
            model.spad_write(0x1000, wimg.tobytes())
            dw = np.zeros((kh * kw, 8), np.uint8)
            dw[:, :c] = wt[0].reshape(kh * kw, c)
            model.spad_write(0x1800, dw.tobytes())
            model.spad_write(0x2000, _records(max(n, c), bias, scale))
            signed = in_fmt == d.FMT_INT8
            common = dict(batch=batch, oh=oh, ow=ow, kh=kh, kw=kw, a_stride=8 * w,
                          img_stride=8 * w * h, c_pitch=8, a_signed=signed, b_signed=signed,
                          in_fmt=in_fmt, bias=True, out_fmt=out_fmt)
            conv = d.conv(1, 0, 0x1000, 0x2400, 0x2000, n=n, cin=c, b_stride=8 * kh * kw,
                          c_stride=32, **common)
            dwc = d.dwconv(1, 0, 0x1800, 0x3000, 0x2000, ch=c, b_stride=8, c_stride=32,
                           **common)
            _run(model, [conv, dwc])
            assert [e.status for e in model.log if e.op in ("CONV", "DWCONV")] == [d.ST_OK] * 2
            rows = batch * oh * ow
            size = 4 if out_fmt == "fp32" else 1
            got = [np.frombuffer(bytes(model.spad_read(base, 32 * rows)), np.uint8).reshape(
                rows, 32)[:, :size * cols].copy() for base, cols in ((0x2400, n), (0x3000, c))]
            outs[out_fmt] = got
        for f32, f8 in zip(outs["fp32"], outs[fmt]):
            assert np.array_equal(f8, table_fp8(f32.view("<u4"), fmt))


def _desc_err(descs):
    model = nh_model.NpuModel(nh_model.ModelConfig.smallcell())
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    model.spad_write(0x200, _records(1, [0], [_f32_bits([1.0])[0]]))
    _run(model, descs)
    return model


def test_array_reserved_combinations():
    """OUT_F8 with OUT_FMT 2 or 3 on MATMUL, CONV and DWCONV: DESC_ERR with
    check bit 6 (OUT_FMT); OUT_FMT 0 and 1 with OUT_F8 are legal."""
    mm = lambda fmt: d.matmul(1, 0, 0x100, 0x400, 0x200, 1, 1, 2, 16, 16, 8, out_fmt=fmt,
                              a_signed=False, b_signed=False)
    cv = lambda fmt: d.conv(1, 0, 0x100, 0x400, 0x200, n=1, cin=8, batch=1, oh=1, ow=1, kh=1,
                            kw=1, a_stride=16, b_stride=16, c_stride=8, img_stride=16,
                            c_pitch=8, out_fmt=fmt)
    dw = lambda fmt: d.dwconv(1, 0, 0x100, 0x400, 0x200, ch=8, batch=1, oh=1, ow=1, kh=1,
                              kw=1, a_stride=16, b_stride=16, c_stride=8, img_stride=16,
                              c_pitch=8, out_fmt=fmt)
    for build in (mm, cv, dw):
        for code in (2, 3):
            model = _desc_err([build(d.OUT_F8_FLAG | code)])
            assert model.log[-2].status == d.ST_DESC_ERR
            assert [e.info for e in model.faults.events] == [nh_checks.CHK_OUT_FMT]
            assert bytes(model.spad_read(0x400, 8)) == bytes(8)
        for fmt in ("e4m3", "e5m2"):
            model = _desc_err([build(fmt)])
            assert model.log[-2].status == d.ST_OK and not model.faults.events


def test_out_f8_reserved_on_other_opcodes():
    """OUT_F8 is a reserved header bit of every opcode but MATMUL, CONV,
    DWCONV and VEC: a static descriptor error of the command processor."""
    hdr = dict(out_f8=True)
    bad = [d.nop(1, **hdr), d.dma(1, 0, "rd", 0x1000, 0, 8, **hdr),
           d.select(1, 0, 1, **hdr), d.imp_clear(1, 1, 1, **hdr),
           d.opcode_only(d.OP_FTAB_LOAD, 1, **hdr)]
    for desc in bad:
        words = d.words_of(desc)
        assert words[1] & 0x80
        assert not nh_checks.header_ok(words), d.decode(desc)["op"]
    for op in (d.OP_MATMUL, d.OP_CONV, d.OP_DWCONV, d.OP_VEC):
        assert nh_checks.header_ok(d.words_of(d.opcode_only(op, 1, **hdr)))
        # Bit 8 stays reserved everywhere.
        words = d.words_of(d.opcode_only(op, 1, **hdr))
        words[1] |= 1 << 8
        assert not nh_checks.header_ok(words)
    model = _desc_err([d.nop(1, **hdr), d.dma(1, 0, "rd", 0x1000, 0, 8, **hdr)])
    assert [e.status for e in model.log if e.op in ("NOP", "DMA")] == [d.ST_DESC_ERR] * 2
    desc = d.attn(1, h=1, dim=8, t=8, q=0, o=0x100, o_stride=8, k=0x200, v=0x400,
                  work=0x800, param=0x1000, out_f8=True)
    assert not nh_checks.header_ok(d.words_of(desc))


def _vec_model():
    model = nh_model.NpuModel(nh_model.ModelConfig.smallcell())
    model.cfg = dataclasses.replace(model.cfg, vector_ops=True)
    return model


VEC_OPS = ("cvt", "add", "mul", "affine", "exp", "gelu", "silu", "recip", "rsqrt", "rmax",
           "rsum", "softmax", "layernorm")


@pytest.mark.parametrize("fmt", FMTS)
def test_vec_fp8_output(fmt):
    """Every VEC operation with an output stage, OUT_F8: the stored bytes
    are the table conversion of the same VEC's FP32 output (after the
    clip), row-major and transposed; OUT_ZP and OUT_SIGNED are ignored."""
    rng = np.random.default_rng(SEED_FP8_OUT + 60)
    rows, cols = 3, 13
    x = (rng.normal(size=(rows, 16)) * np.exp2(rng.integers(-18, 12, size=(rows, 16))))
    x = x.astype(np.float32)
    x[0, 0], x[1, 1], x[2, 2] = np.nan, np.inf, -np.inf
    y = rng.normal(size=(rows, 16)).astype(np.float32) * 300
    gb = np.stack([rng.normal(size=16), rng.normal(size=16)], axis=1).astype(np.float32)
    for op in VEC_OPS:
        outs = {}
        for out_fmt, transpose in (("fp32", False), (fmt, False), (fmt, True)):
            model = _vec_model()
            model.spad_write(0x3000, v.image_bytes(image_words()))
            put(model, 0, x)
            put(model, 0x100, y)
            put(model, 0x200, gb)
            red = op in ("rmax", "rsum")
            ncols = 1 if red else cols
            size = 4 if out_fmt == "fp32" else 1
            c_st = 64 if not transpose else 8
            kw = dict(a_fmt="fp32", out_fmt=out_fmt, transpose=transpose, out_zp=0x55,
                      out_signed=True)
            if op in ("add", "mul"):
                kw.update(b=0x100, b_stride=64, b_fmt="fp32",
                          b_mode="tensor" if op == "add" else "row")
            if op == "affine":
                kw.update(scale=2.0**9, bias=-1.0, clip=(-1e6, 3e4))
            if op == "softmax":
                kw.update(scale=0.5)
            if op == "layernorm":
                kw.update(p=0x200, scale=float(np.float32(1.0 / cols)), bias=1e-5)
            desc = v.vec(1, op, rows, cols, 0, 64, 0x800, c_st, **kw)
            sts = vec_run(model, [v.ftab_load(1, 0xF, 0x3000), desc])
            assert sts == [d.ST_OK, d.ST_OK], (op, out_fmt)
            if transpose:
                raw = np.frombuffer(bytes(model.spad_read(0x800, 8 * ncols)), np.uint8)
                got = raw.reshape(ncols, 8)[:, :rows].T
            else:
                raw = np.frombuffer(bytes(model.spad_read(0x800, 64 * rows)), np.uint8)
                got = raw.reshape(rows, 64)[:, :size * ncols]
            outs[(out_fmt, transpose)] = got.copy()
        want = table_fp8(outs[("fp32", False)].copy().view("<u4"), fmt)
        assert np.array_equal(outs[(fmt, False)], want), op
        assert np.array_equal(outs[(fmt, True)], want), op


def test_vec_reserved_combinations():
    """VEC: OUT_F8 with OUT_FMT 2 or 3, OUT_F8 on REQUANT: descriptor
    errors that write nothing; FP8 outputs are legal."""
    model = _vec_model()
    ok = dict(rows=1, cols=8, a=0, a_stride=32, c=0x100, c_stride=32)
    bad = [v.vec(1, "cvt", out_fmt=d.OUT_F8_FLAG | 2, **ok),
           v.vec(1, "cvt", out_fmt=d.OUT_F8_FLAG | 3, **ok),
           v.vec(1, "requant", a_fmt="int32", out_fmt="int8", p=0x200, out_f8=True, **ok)]
    good = [v.vec(1, "cvt", out_fmt="e4m3", **ok), v.vec(1, "cvt", out_fmt="e5m2", **ok)]
    put(model, 0, np.full(8, 1.5, np.float32))
    sts = vec_run(model, bad, sev_log=True)
    assert sts == [d.ST_DESC_ERR] * 3
    assert bytes(model.spad_read(0x100, 32)) == bytes(32)
    sts = vec_run(model, good, sev_log=True)
    assert sts[-2:] == [d.ST_OK] * 2
    assert bytes(model.spad_read(0x100, 8)) == bytes([0x3E] * 8)  # 1.5 in E5M2 (the last VEC)


def test_vec_attention_operations_refuse_out_f8():
    """OUT_F8 on ATT_P1, ATT_FLAG, ATT_P2 and ATT_IMP is a descriptor
    error; the same descriptors without it are legal."""
    for op in ("att_p1", "att_flag", "att_p2", "att_imp"):
        cols = 1 if op == "att_flag" else 8
        plain = att.att_vec(1, op, 2, cols, a=0, a_stride=64, c=0x400, c_stride=64)
        assert att.check_att(d.words_of(plain), 4), op
        words = d.words_of(att.att_vec(1, op, 2, cols, a=0, a_stride=64, c=0x400, c_stride=64,
                                       out_f8=True))
        assert words[1] & 0x80
        assert not att.check_att(words, 4), op
