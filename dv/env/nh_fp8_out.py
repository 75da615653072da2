"""FP8 output formats (OUT_FMT FP8 E4M3 and FP8 E5M2) in the test environment.

An FP8 output stores, one byte per element, the FP32 value ``v`` that the
floating-point output path would store with OUT_FMT FP32 (or, for a VEC,
the output stage's ``t`` after the clip), rounded to nearest, ties to even,
directly from FP32, with subnormal results, signed zeros below half the
smallest subnormal, saturation to the largest finite value of the sign
(for every value that would round above it and for the infinities) and
0x7F for every NaN (Descriptors, jobs and numerics, "FP8 outputs").

This module holds what the tests share:

* ``fp8_out_values``: stored codes as float64 (0x7F and, in E4M3, 0xFF are
  NaN; an E5M2 infinity code, which no rule produces, decodes as infinity
  so that a range check rejects it);
* ``fp8_out_range``: the interval a stored value may take given a float64
  reference interval (one rounding of half a unit in the last place, the
  half of the smallest subnormal, saturation), for the float64 bounds;
* ``fp8_out_classes``: counts of the boundary classes that FP32 values
  fall in (saturated, ties, subnormal results, results that round to
  zero, NaN, negative zero), from the FP32 bits of the twin output, so
  that a test can show which boundaries its stimulus reached;
* ``table_codes``: the independent conversion of the model's self-tests (a
  table of all codes and the nearest-even choice by exact comparison),
  which the tests apply to the FP32 twin output of the same command;
* ``fp8_targets``: FP32 values on the boundaries of both formats for the
  directed jobs.
"""

import ml_dtypes
import numpy as np

from model.test_fp8_out_model import table_fp8

FP8_OUTS = ("e4m3", "e5m2")
FP8_DTYPES = {"e4m3": ml_dtypes.float8_e4m3fn, "e5m2": ml_dtypes.float8_e5m2}
# Largest finite magnitude, smallest subnormal, mantissa bits, 1 - bias.
FP8_MAX = {"e4m3": 448.0, "e5m2": 57344.0}
FP8_MIN_SUB = {"e4m3": 2.0**-9, "e5m2": 2.0**-16}
FP8_MBITS = {"e4m3": 3, "e5m2": 2}
FP8_EMIN = {"e4m3": -6, "e5m2": -14}
FP8_NAN = 0x7F


def is_fp8_out(fmt):
    return fmt in FP8_OUTS


def fp8_out_values(codes, fmt):
    """float64 values of stored FP8 output codes."""
    codes = np.asarray(codes).astype(np.uint8)
    with np.errstate(invalid="ignore"):
        vals = codes.view(FP8_DTYPES[fmt]).astype(np.float64)
    return np.where(codes == FP8_NAN, np.nan, vals)


def fp8_out_range(lo, hi, fmt):
    """[lo', hi'] of a stored FP8 value whose exact source lies in [lo, hi]:
    widened by half a unit in the last place (relative 2^-(M+1)) and half
    the smallest subnormal, then saturated to the largest finite value."""
    rel = 2.0**-(FP8_MBITS[fmt] + 1)
    tiny = FP8_MIN_SUB[fmt] / 2
    top = FP8_MAX[fmt]
    lo = np.asarray(lo, dtype=np.float64)
    hi = np.asarray(hi, dtype=np.float64)
    lo2 = np.clip(lo - rel * np.abs(lo) - tiny, -top, top)
    hi2 = np.clip(hi + rel * np.abs(hi) + tiny, -top, top)
    return lo2, hi2


def table_codes(v_bits, fmt):
    """FP8 codes of FP32 bits by the independent table formulation."""
    return table_fp8(np.asarray(v_bits, dtype=np.uint32), fmt)


def fp8_out_classes_mask(v_bits, fmt):
    """Per element: True where the FP32 value is a rounding tie of the
    format (finite, inside the range, exactly halfway between two
    neighbouring FP8 values or between zero and the smallest subnormal)."""
    bits = np.asarray(v_bits, dtype=np.uint32)
    with np.errstate(invalid="ignore", over="ignore"):
        x = bits.view(np.float32).astype(np.float64)
    mag = np.where(np.isnan(x), 0.0, np.abs(x))
    emin, mbits = FP8_EMIN[fmt], FP8_MBITS[fmt]
    with np.errstate(divide="ignore", invalid="ignore"):
        e = np.floor(np.log2(np.where(mag > 0, mag, 1.0)))
        quantum = np.exp2(np.maximum(e, emin) - mbits)
        frac = mag / quantum - np.floor(mag / quantum)
    inside = (mag > 0) & (mag <= FP8_MAX[fmt]) & np.isfinite(mag)
    return inside & (frac == 0.5)


def fp8_out_classes(v_bits, fmt):
    """Counts of the boundary classes of FP32 values ``v_bits``: 'saturated'
    (an infinity or a finite value above the largest finite magnitude,
    the rounding ties at the top included), 'tie' (finite, inside the range,
    exactly halfway between two neighbouring FP8 values or between zero and
    the smallest subnormal), 'subnormal' (rounds to a nonzero subnormal),
    'to_zero' (nonzero, rounds to zero), 'nan', 'neg_zero' (-0)."""
    bits = np.asarray(v_bits, dtype=np.uint32).reshape(-1)
    with np.errstate(invalid="ignore", over="ignore"):
        x = bits.view(np.float32).astype(np.float64)
    nan = np.isnan(x)
    mag = np.where(nan, 0.0, np.abs(x))
    top = FP8_MAX[fmt]
    sat = mag > top
    mbits = FP8_MBITS[fmt]
    tie = fp8_out_classes_mask(bits, fmt)
    codes = table_codes(bits, fmt)
    mag_code = codes & 0x7F
    sub = ~nan & (mag_code != 0) & ((mag_code >> mbits) == 0)
    to_zero = ~nan & (mag > 0) & (mag_code == 0)
    return {
        "saturated": int(sat.sum()),
        "tie": int(tie.sum()),
        "subnormal": int(sub.sum()),
        "to_zero": int(to_zero.sum()),
        "nan": int(nan.sum()),
        "neg_zero": int((bits == 0x80000000).sum()),
    }


def add_classes(total, more):
    for key, val in more.items():
        total[key] = total.get(key, 0) + val
    return total


def fp8_targets():
    """FP32 values on the boundaries of both FP8 output formats: ties to
    even among normals and subnormals (down and up), the values just beside
    them, a value above a tie whose BF16 rounding is the tie (a rounding
    through BF16 would go the other way), half the smallest subnormal and
    beside it, the subnormal/normal border, the largest finite value, the
    tie above it, just above that, huge values, infinities, a NaN, signed
    zeros, and ordinary values; both signs where it matters."""
    nxt = lambda x, to: float(np.nextafter(np.float32(x), np.float32(to)))
    vals = []
    for fmt in FP8_OUTS:
        m = FP8_MBITS[fmt]
        sub = FP8_MIN_SUB[fmt]
        top = FP8_MAX[fmt]
        ulp1 = 2.0**-m
        vals += [
            1 + ulp1 / 2,  # tie to the even 1.0
            -(1 + 3 * ulp1 / 2),  # tie to the even 1 + 2 ulp
            nxt(1 + ulp1 / 2, 2),  # just above a tie
            nxt(1 + ulp1 / 2, 0),  # just below it
            1 + ulp1 / 2 + 2.0**-20,  # above the tie; its BF16 rounding is the tie
            sub,
            -sub,
            1.5 * sub,  # subnormal tie to even
            2.5 * sub,
            sub / 2,  # half the smallest subnormal: to +0
            -sub / 2,  # to -0
            nxt(sub / 2, 1),  # just above: the smallest subnormal
            sub / 4,
            (2**m - 0.5) * sub,  # tie at the subnormal/normal border
            2.0**FP8_EMIN[fmt],  # smallest normal
            top,
            -top,
            top * (1 + ulp1 / 4),  # the tie above the largest finite value
            nxt(top * (1 + ulp1 / 4), np.inf),
            -3 * top,
        ]
    vals += [1e30, -1e38, np.inf, -np.inf, np.nan, 0.0, -0.0, 0.3, -5.75, 100.0, 3e4, 2.0**-30]
    return np.array(vals, dtype=np.float32)
