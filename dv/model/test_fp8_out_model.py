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
"""

import sys
from fractions import Fraction
from pathlib import Path

import ml_dtypes
import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import nh_desc as d  # noqa: E402
from model import nh_fp as fp  # noqa: E402
from model.test_fp8_model import decode_fp8  # noqa: E402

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
