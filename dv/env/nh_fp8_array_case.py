"""ARRAY commands with FP8 inputs (IN_FMT FP8 E4M3 and FP8 E5M2).

Descriptors, jobs and numerics, ARRAY: an FP8 element is one byte, stored
with the INT8 address formulas (K-contiguous rows of K bytes, K-major
sides one byte per element per line, C_PITCH at least C bytes), widened
exactly to BF16 before the array, and the command is the BF16 command on
the widened operands: FP32 bias and scale records, no zero points, the
even/odd FP32 accumulation, every OUT_FMT of the floating-point path.

``NhFp8ArrayCase`` is ``NhFpArrayCase`` with one-byte operand images of FP8
codes. Operands are random finite codes (the exponent field within
``exp_spread`` of the bias, or the whole finite range when ``exp_spread``
is None) with ``specials`` positions of A (and of B for MATMUL) replaced by
special codes (NaN of both signs, E5M2 infinities, the largest finite
value, subnormals, -0). The bit-exact expected result is the model's
(through the scoreboard's memory image); the independent references are
float64 NumPy on the operands decoded by ml_dtypes and onnxruntime's FP32
MatMul and Conv on the operands decoded by onnxruntime's own Cast of the
ONNX FP8 types, each within the bound of the even/odd order. A result whose
reference is not finite (an operand NaN or infinity reached it) must be a
NaN where the reference is a NaN, and the same infinity (or the saturated
integer) where it is an infinity.
"""

import ml_dtypes
import numpy as np

from env import nh_fp8_out
from env.nh_array_case import NhArrayCase
from env.nh_fp_array_case import FP_OUTS, NhFpArrayCase
from model import nh_desc, nh_onnx_fp

FP8_CODES = {"e4m3": nh_desc.FMT_FP8E4M3, "e5m2": nh_desc.FMT_FP8E5M2}
FP8_DTYPES = {"e4m3": ml_dtypes.float8_e4m3fn, "e5m2": ml_dtypes.float8_e5m2}
# (exponent bits, mantissa bits, bias) of the formats' definitions.
FP8_LAYOUT = {"e4m3": (4, 3, 7), "e5m2": (5, 2, 15)}
# Special codes: NaN, -NaN, -0, +-largest finite, smallest and largest
# subnormal, -subnormal; E5M2 also +-inf.
FP8_SPECIALS = {
    "e4m3": [0x7F, 0xFF, 0x80, 0x7E, 0xFE, 0x01, 0x07, 0x83],
    "e5m2": [0x7F, 0xFD, 0x80, 0x7B, 0xFB, 0x01, 0x03, 0x82, 0x7C, 0xFC],
}


def fp8_finite_codes(rng, shape, fmt, spread=None):
    """Random finite FP8 codes of ``fmt``; with ``spread`` the exponent
    field lies within ``spread`` of the bias (subnormals and zero included
    when the spread reaches exponent field 0)."""
    ebits, mbits, bias = FP8_LAYOUT[fmt]
    top = (1 << ebits) - 1
    sign = rng.integers(0, 2, size=shape).astype(np.uint8) << 7
    lo, hi = (0, top) if spread is None else (max(0, bias - spread), min(top, bias + spread))
    if fmt == "e5m2":
        hi = min(hi, top - 1)  # exponent 31 is infinity or NaN
    exp = rng.integers(lo, hi + 1, size=shape).astype(np.uint8)
    man = rng.integers(0, 1 << mbits, size=shape).astype(np.uint8)
    codes = (sign | (exp << mbits) | man).astype(np.uint8)
    if fmt == "e4m3":
        # S.1111.111 is the NaN: the largest finite magnitude instead.
        codes = np.where((codes & 0x7F) == 0x7F, codes ^ 0x01, codes).astype(np.uint8)
    return codes


def sprinkle_specials(rng, codes, fmt, count):
    """``codes`` with ``count`` random positions replaced by special codes."""
    codes = np.array(codes, dtype=np.uint8, copy=True)
    flat = codes.reshape(-1)
    count = min(int(count), flat.size)
    if count:
        pos = rng.choice(flat.size, size=count, replace=False)
        flat[pos] = rng.choice(FP8_SPECIALS[fmt], size=count)
    return codes


def fp8_f64(codes, fmt):
    """float64 values of FP8 codes decoded by ml_dtypes."""
    return np.asarray(codes).astype(np.uint8).view(FP8_DTYPES[fmt]).astype(np.float64)


class NhFp8ArrayCase(NhFpArrayCase):
    """One ARRAY command with FP8 operands (see the module text)."""

    @staticmethod
    def fp8_params(kind, rng, cfg, fmt, limits=None, **fields):
        """Random choices: shapes and convolution geometry as
        ``NhArrayCase.random_params``, IN_FMT ``fmt`` ('e4m3' or 'e5m2'), a
        random OUT_FMT of the floating-point path (FP32, BF16, INT32, INT8),
        no zero points or signedness flags, the exponent spread and the
        special-value count (``exp_spread``, ``specials``)."""
        p = NhArrayCase.random_params(kind, rng, cfg, limits)
        p["in_fmt"] = fmt
        p["out_fmt"] = str(rng.choice(FP_OUTS))
        p.update(a_signed=False, b_signed=False, a_zp=0)
        p["exp_spread"] = int(rng.choice([2, 4])) if rng.integers(0, 3) else None
        p["specials"] = 0
        p.update(fields)
        if kind == "dwconv":
            p["n"] = p["c"]
            p["b_kmajor"] = False
        if kind != "matmul":
            # One byte per element: a DMA halo needs C a multiple of 8, as
            # for INT8 (random_params chooses C in {8, 16} then).
            if p["halo_dma"] and p["c"] % 8:
                raise ValueError("a halo inserted by the DMA needs 8-byte pixels")
            pt, pb, pl, pr = p["pad"]
            p["h"] = max(p["h"], (p["kh"] - 1) * p["dh"] + 1 - pt - pb, 1)
            p["w"] = max(p["w"], (p["kw"] - 1) * p["dw"] + 1 - pl - pr, 1)
        if p["out_fmt"] != "int8":
            p["clip"] = None
        elif p.get("clip") is None and rng.integers(0, 3) == 0:
            lo, hi = (-100, 90) if p["out_signed"] else (20, 230)
            p["clip"] = (int(rng.integers(lo, lo + 40)), int(rng.integers(hi - 40, hi)))
        return p

    @property
    def fmt(self):
        return self.p["in_fmt"]

    @property
    def bf16_in(self):
        # Floating-point operands: FP32 bias records and the BF16 numerics.
        return True

    @property
    def elem(self):
        return 1

    # ------------------------------------------------------------ operands
    def _bf16(self, shape):
        """FP8 codes (the base class's floating-point operand generator)."""
        return fp8_finite_codes(self.rng, shape, self.fmt, self.p.get("exp_spread"))

    def _make_operands(self):
        super()._make_operands()
        count = self.p.get("specials", 0)
        if not count:
            return
        # Special codes in A (and in B of a MATMUL): the records' scales
        # were sized from the finite operands, as they stay.
        if self.kind == "matmul":
            self.a = sprinkle_specials(self.rng, self.a, self.fmt, count)
            self.b = sprinkle_specials(self.rng, self.b, self.fmt, max(1, count // 2))
        else:
            pt, pb, pl, pr = self.p.get("pad", (0, 0, 0, 0))
            self.x = sprinkle_specials(self.rng, self.x.astype(np.uint8), self.fmt, count)
            self.xp[:, pt:pt + self.p["h"], pl:pl + self.p["w"], :] = self.x

    def _operand_f64(self, bits):
        return fp8_f64(bits, self.fmt)

    def _operand_f32(self, bits):
        return nh_onnx_fp.widen_fp8(np.asarray(bits).astype(np.uint8), self.fmt)

    # ------------------------------------------------------------ placement
    def _img(self, shape):
        return np.zeros(shape, dtype=np.uint8)

    def _bytes(self, values):
        return np.asarray(values).astype(np.uint8)

    # ------------------------------------------------------------ references
    def check_output(self, raw, onnx=False, mask=None):
        """Number of stored values outside the reference's range; results of
        a non-finite reference must be NaN (a NaN reference; INT outputs: the
        conversion of NaN, 0) or the same infinity (or its saturation);
        ``mask``: None or the boolean [M, N] of the results to count."""
        p = self.p
        got = self.decode_output(raw)
        with np.errstate(invalid="ignore", over="ignore"):
            v, bound = self.reference(onnx)
        finite = np.isfinite(v) & np.isfinite(bound)
        lo, hi = self.expected_range(np.where(finite, v, 0.0), np.where(finite, bound, 0.0))
        bad = finite & ((got < lo) | (got > hi))
        nan = np.isnan(v)
        inf = np.isinf(v)
        if p["out_fmt"] in ("fp32", "bf16"):
            bad |= nan & ~np.isnan(got)
            bad |= inf & (got != v)
        elif nh_fp8_out.is_fp8_out(p["out_fmt"]):
            # FP8 output: a NaN reference stores the NaN code, an infinity the
            # largest finite value of its sign, a finite one no NaN.
            bad |= nan & ~np.isnan(got)
            bad |= inf & (got != np.sign(v) * nh_fp8_out.FP8_MAX[p["out_fmt"]])
            bad |= finite & np.isnan(got)
        else:
            zlo, zhi = self.expected_range(np.zeros_like(v), np.zeros_like(v))
            bad |= nan & ((got < zlo) | (got > zhi))
            sat = np.where(v > 0, 2.0**40, -2.0**40)
            slo, shi = self.expected_range(sat, np.zeros_like(v))
            bad |= inf & ((got < slo) | (got > shi))
        # A non-finite bound with a finite reference (an infinite term that
        # cancelled): nothing to compare against; the model checks the bits.
        if mask is not None:
            bad &= mask
        return int(bad.sum())

    def non_finite_results(self):
        """Count of results whose float64 reference is not finite."""
        with np.errstate(invalid="ignore", over="ignore"):
            v, _ = self.reference()
        return int((~np.isfinite(v)).sum())

    # ------------------------------------------------------------ descriptors
    def array_descriptor(self, job, **hdr):
        desc = NhArrayCase.array_descriptor(self, job, **hdr)
        words = nh_desc.words_of(desc)
        nh_desc.set_field(words, nh_desc.AR_FLAGS_WORD, nh_desc.AR_IN_FMT, FP8_CODES[self.fmt],
                          "in_fmt")
        return nh_desc.raw(words)

    def describe(self):
        return "fp8 " + NhArrayCase.describe(self)
