"""Floating-point numerics of Nuthatch-NPU: FP32 and BF16 as Descriptors, jobs
and numerics, section "Floating-point conventions", defines them.

Values travel as bit patterns (NumPy uint32 arrays for FP32, uint16 for BF16).
Every operation returns the specified bits:

* ``fl`` rounds an exact result to FP32 with round to nearest, ties to even,
  with an unbounded exponent; a rounded magnitude at or above 2^128 is
  infinity of the result's sign, one below 2^-126 is zero of the result's sign
  (flush to zero);
* an input whose exponent field is zero is taken as zero of its sign;
* every NaN result is the canonical quiet NaN 0x7FC00000 (BF16 0x7FC0).

FP8 inputs (IN_FMT FP8 E4M3 and FP8 E5M2) are widened exactly to BF16 before
the array (``fp8_to_bf16``): every finite value, subnormals included, is a
BF16 value and its widened form a BF16 normal (or zero), so the BF16 path's
treatment of zero exponent fields never touches it; E5M2 infinities become
BF16 infinities and every NaN the canonical 0x7FC0.  From there an FP8
command is the BF16 command on the widened operands, one byte per element in
the scratchpad.

No result relies on a double rounding.  Products and integer conversions are
formed exactly in float64 (a 24 x 24-bit product has at most 48 significant
bits and an exponent inside float64's normal range; an integer below 2^53 is
exact) and then rounded once by ``round_f64``, which rounds the float64
significand to 24 bits with ``rint`` (exact: the scaled significand is below
2^24 and ``rint`` rounds ties to even) before any range check.  Sums of two
FP32 values use NumPy's float32 addition, which is IEEE 754 correctly rounded;
the only difference from ``fl`` is gradual underflow, and it cannot change the
result: both operands are zero or normal, so the exact sum is a multiple of
2^-149, and a sum below 2^-126 in magnitude is then exact both as a subnormal
and as a 24-bit value and is flushed here, while a sum at or above 2^-126 is
rounded identically by both.  ``fl_fraction`` is an independent evaluation of
``fl`` on Python fractions that the self-tests compare against.
"""

from fractions import Fraction

import ml_dtypes
import numpy as np

from . import nh_desc as d

FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0
FP32_SIGN = 0x80000000
FP32_EXP = 0x7F800000
FP32_MAN = 0x007FFFFF
FP32_INF = 0x7F800000
MIN_NORMAL = 2.0**-126
OVERFLOW = 2.0**128
INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1


def _u32(bits):
    return np.asarray(bits, dtype=np.uint64).astype(np.uint32)


def is_nan(bits):
    bits = _u32(bits)
    return ((bits & FP32_EXP) == FP32_EXP) & ((bits & FP32_MAN) != 0)


def daz(bits):
    """FP32 inputs with a zero exponent field taken as zero of their sign."""
    bits = _u32(bits)
    return np.where((bits & FP32_EXP) == 0, bits & FP32_SIGN, bits).astype(np.uint32)


def to_f64(bits):
    """FP32 bits (after ``daz``) as exact float64 values."""
    with np.errstate(invalid="ignore"):
        return daz(bits).view(np.float32).astype(np.float64)


def from_f32(values):
    """FP32 bits of float32 values, with the block's subnormal and NaN rules
    applied to the result (``fp32_add`` explains why this equals ``fl``)."""
    values = np.asarray(values, dtype=np.float32)
    bits = values.view(np.uint32).copy()
    bits = np.where((bits & FP32_EXP) == 0, bits & FP32_SIGN, bits)
    return np.where(np.isnan(values), FP32_QNAN, bits).astype(np.uint32)


def round_f64(x):
    """``fl`` of exact float64 values (infinities and NaN allowed)."""
    x = np.asarray(x, dtype=np.float64)
    with np.errstate(all="ignore"):
        mant, exp = np.frexp(x)  # x = mant * 2^exp, 0.5 <= |mant| < 1
        sig = np.rint(np.ldexp(mant, 24))  # 24-bit significand, ties to even
        rounded = np.ldexp(sig, exp - 24)
        mag = np.abs(rounded)
        neg = np.signbit(x)
        out = rounded.astype(np.float32).view(np.uint32).copy()
    out = np.where(mag >= OVERFLOW, FP32_INF, out)
    out = np.where(mag < MIN_NORMAL, 0, out)
    out = np.where((mag >= OVERFLOW) | (mag < MIN_NORMAL), out | np.where(neg, FP32_SIGN, 0), out)
    out = np.where(np.isnan(x), FP32_QNAN, out)
    return out.astype(np.uint32)


def fp32_add(a_bits, b_bits):
    """``fl(a + b)`` of FP32 bit patterns."""
    a = daz(a_bits).view(np.float32)
    b = daz(b_bits).view(np.float32)
    with np.errstate(all="ignore"):
        return from_f32(a + b)


def fp32_mul(a_bits, b_bits):
    """``fl(a * b)`` of FP32 bit patterns (exact product, one rounding)."""
    with np.errstate(all="ignore"):
        return round_f64(to_f64(a_bits) * to_f64(b_bits))


def bf16_to_fp32(b16):
    """BF16 bits widened to FP32 bits (the upper half)."""
    return (np.asarray(b16, dtype=np.uint64).astype(np.uint32) & 0xFFFF) << 16


def bf16_mul(a16, b16):
    """``fl`` of the exact product of two BF16 values, as FP32 bits."""
    return fp32_mul(bf16_to_fp32(a16), bf16_to_fp32(b16))


FP8_DTYPES = {d.FMT_FP8E4M3: ml_dtypes.float8_e4m3fn, d.FMT_FP8E5M2: ml_dtypes.float8_e5m2}
FP_IN_FMTS = (d.FMT_BF16, d.FMT_FP8E4M3, d.FMT_FP8E5M2)


def fp_input(f):
    """True when an ARRAY command's operands are floating point (BF16 or
    FP8): no zero points, FP32 bias, the BF16 accumulation."""
    return f.get("in_fmt") in FP_IN_FMTS


def in_elem_bytes(f):
    """Bytes per operand element of an ARRAY command: two for BF16, one for
    INT8 and FP8 (INT4 weights are addressed by their packed byte)."""
    return 2 if f.get("in_fmt") == d.FMT_BF16 else 1


def fp8_to_bf16(codes, in_fmt):
    """FP8 codes (bytes) of IN_FMT ``in_fmt`` widened to BF16 bits: the
    value through ml_dtypes' exact conversion to float32, whose low 16 bits
    are then zero; every NaN to 0x7FC0, +-0 and E5M2 +-inf kept."""
    codes = np.asarray(codes, dtype=np.uint8)
    vals = codes.view(FP8_DTYPES[in_fmt]).astype(np.float32)
    f32 = vals.view(np.uint32)
    out = (f32 >> 16).astype(np.uint16)
    return np.where(np.isnan(vals), BF16_QNAN, out).astype(np.uint16)


def fp32_to_bf16(bits):
    """FP32 to BF16: round to nearest even on bit 16, overflow to infinity,
    NaN to 0x7FC0 (an input with a zero exponent field is zero)."""
    bits = daz(bits).astype(np.uint64)
    rounded = (bits + 0x7FFF + ((bits >> 16) & 1)) >> 16
    return np.where(is_nan(bits), BF16_QNAN, rounded).astype(np.uint16)


# FP8 output formats: (exponent bits, mantissa bits, bias, code of the
# largest finite magnitude). Both formats store any NaN as 0x7F.
FP8_OUT_LAYOUT = {"e4m3": (4, 3, 7, 0x7E), "e5m2": (5, 2, 15, 0x7B)}
FP8_OUT_NAN = 0x7F


def fp32_to_fp8(bits, fmt):
    """FP32 bits to FP8 codes of ``fmt`` ('e4m3' or 'e5m2'), the FP8 output
    conversion: round to nearest, ties to even, directly from the FP32
    value (no intermediate BF16 rounding); subnormal results kept, a value
    at or below half the smallest subnormal a zero of its sign; a value
    that would round above the largest finite magnitude, and an infinity,
    the largest finite value of its sign (saturation); any NaN 0x7F; an
    FP32 input with a zero exponent field a zero of its sign (such a value
    is far below half the smallest FP8 subnormal in both formats).

    Integer arithmetic on the fields: the 24-bit significand ``s`` of an
    FP32 normal with unbiased exponent ``e`` is divided by the quantum of
    the FP8 binade ``max(e, emin)`` (``emin = 1 - bias``) with one round to
    nearest even; the code is then ``(max(e, emin) - emin) << M`` plus the
    rounded quotient, so that a quotient that rounds up to the next binade
    carries into the exponent field and a subnormal's quotient is its code."""
    ebits, mbits, bias, max_code = FP8_OUT_LAYOUT[fmt]
    bits = _u32(bits).astype(np.int64)
    sign = np.where(bits & FP32_SIGN, 0x80, 0)
    exp_field = (bits >> 23) & 0xFF
    sig = (bits & FP32_MAN) | (1 << 23)
    emin = 1 - bias
    e = exp_field - 127
    binade = np.maximum(e, emin)
    # quotient = sig / 2^shift; shift >= 23 - M; past 26 the quotient is
    # below 1/4 whatever the shift, so 26 rounds it to zero as well.
    shift = np.minimum(binade - mbits - (e - 23), 26)
    quo = sig >> shift
    rem = sig & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    up = (rem > half) | ((rem == half) & (quo & 1 == 1))
    mag = ((binade - emin) << mbits) + quo + up
    mag = np.minimum(mag, max_code)
    mag = np.where(exp_field == 0, 0, mag)  # zeros and FP32 subnormals
    mag = np.where(exp_field == 0xFF, max_code, mag)  # infinities saturate
    out = sign | mag
    out = np.where(is_nan(bits), FP8_OUT_NAN, out)
    return out.astype(np.uint8)


def fp32_to_int(bits, lo=INT32_MIN, hi=INT32_MAX):
    """FP32 to an integer range: round to nearest, ties to even, then
    saturate; NaN converts to 0 (int64 array)."""
    x = to_f64(bits)
    nan = np.isnan(x)
    with np.errstate(all="ignore"):
        r = np.clip(np.rint(np.where(nan, 0.0, x)), lo, hi)
    return r.astype(np.int64)


def int_to_fp32(values):
    """``fl`` of integers below 2^53 in magnitude (INT32 to FP32)."""
    return round_f64(np.asarray(values, dtype=np.int64).astype(np.float64))


# ------------------------------------------------------------ independent reference


def fl_fraction(value):
    """``fl`` of an exact rational value (``Fraction``), or of the strings
    'inf', '-inf', 'nan', by exact integer arithmetic; returns FP32 bits."""
    if isinstance(value, str):
        return {"inf": FP32_INF, "-inf": FP32_INF | FP32_SIGN, "nan": FP32_QNAN}[value]
    value = Fraction(value)
    sign = FP32_SIGN if value < 0 else 0
    mag = abs(value)
    if mag == 0:
        return sign
    exp = mag.numerator.bit_length() - mag.denominator.bit_length()
    if Fraction(2)**exp > mag:
        exp -= 1
    if Fraction(2)**(exp + 1) <= mag:
        exp += 1
    # 2^exp <= mag < 2^(exp+1); scale to a 24-bit integer part.
    scaled = mag / Fraction(2)**(exp - 23)
    sig = scaled.numerator // scaled.denominator
    rest = scaled - sig
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and sig & 1):
        sig += 1
    if sig == 1 << 24:
        sig >>= 1
        exp += 1
    if exp >= 128:
        return sign | FP32_INF
    if exp < -126:
        return sign
    return sign | ((exp + 127) << 23) | (sig & FP32_MAN)


def fraction_of(bits):
    """Exact value of FP32 bits after ``daz`` (``None`` for NaN, 'inf' or
    '-inf' for infinities)."""
    bits = int(daz(bits))
    sign = -1 if bits & FP32_SIGN else 1
    exp = (bits >> 23) & 0xFF
    man = bits & FP32_MAN
    if exp == 0xFF:
        return None if man else ("inf" if sign > 0 else "-inf")
    if exp == 0:
        return Fraction(0)
    return sign * Fraction((1 << 23) | man) * Fraction(2)**(exp - 150)


# ------------------------------------------------------------ reductions


def paired_sum(products, shape=()):
    """The BF16 accumulation order of Descriptors, jobs and numerics, section
    "BF16 accumulation": ``products`` is a sequence over k of FP32 bit arrays
    (of ``shape``), ``None`` for a skipped term; E sums the even k and O the
    odd k, each starting at +0 and updated in increasing k with one rounding
    per step; the result is ``fl(E + O)``."""
    even = np.zeros(shape, dtype=np.uint32)
    odd = np.zeros(shape, dtype=np.uint32)
    for k, prod in enumerate(products):
        if prod is None:
            continue  # a skipped term leaves its partial sum unchanged
        if k % 2 == 0:
            even = fp32_add(even, prod)
        else:
            odd = fp32_add(odd, prod)
    return fp32_add(even, odd)


# ------------------------------------------------------------ ARRAY floating-point path


def array_index(f, kind, elem):
    """Scratchpad byte addresses (unwrapped) of the operands of an ARRAY
    command whose elements are ``elem`` bytes: MATMUL and CONV give a(m,k)
    [M, K] and b(k,n) [K, N]; DWCONV gives a(m,t,n) [M, T, N] and w(t,n)
    [T, N] over the kernel taps t = (ky, kx).

    Element offsets are multiplied by ``elem``; C_PITCH, the strides and the
    image stride stay in bytes (Descriptors, jobs and numerics, "Element
    size").  A B_KMAJOR CONV weight row is ``(ky*KW + kx)*(C_PITCH/elem) + c``:
    the k index of the weight with the input pixel's pitch counted in
    elements (the reading this model takes for BF16)."""
    m_idx = np.arange(f["m"], dtype=np.int64)
    n_idx = np.arange(f["n"], dtype=np.int64)
    # B byte column of channel n: INT4 weights pack channels 2p and 2p+1 in
    # the byte of channel p (elements of one byte).
    b_col = n_idx >> 1 if f.get("in_fmt") == d.FMT_INT4 else n_idx
    if kind == "matmul":
        k_idx = np.arange(f["k"], dtype=np.int64)
        if f["a_kmajor"]:
            a_index = f["a"] + k_idx[None, :] * f["a_stride"] + elem * m_idx[:, None]
        else:
            a_index = f["a"] + m_idx[:, None] * f["a_stride"] + elem * k_idx[None, :]
        if f["b_kmajor"]:
            b_index = f["b"] + k_idx[:, None] * f["b_stride"] + elem * b_col[None, :]
        else:
            b_index = f["b"] + b_col[None, :] * f["b_stride"] + elem * k_idx[:, None]
        return a_index, b_index
    img = np.arange(f["batch"], dtype=np.int64)
    oy = np.arange(f["oh"], dtype=np.int64)
    ox = np.arange(f["ow"], dtype=np.int64)
    pix = (img[:, None, None] * f["img_stride"] + (oy * f["sh"])[None, :, None] * f["a_stride"]
           + (ox * f["sw"])[None, None, :] * f["c_pitch"]).reshape(-1)
    ky = np.arange(f["kh"], dtype=np.int64)
    kx = np.arange(f["kw"], dtype=np.int64)
    tap_off = ((ky * f["dh"])[:, None] * f["a_stride"]
               + (kx * f["dw"])[None, :] * f["c_pitch"]).reshape(-1)
    tap = (ky[:, None] * f["kw"] + kx[None, :]).reshape(-1)
    if kind == "dwconv":
        a_index = (f["a"] + pix[:, None, None] + tap_off[None, :, None]
                   + elem * n_idx[None, None, :])
        w_index = f["b"] + tap[:, None] * f["b_stride"] + elem * b_col[None, :]
        return a_index, w_index
    chans = np.arange(f["k"], dtype=np.int64)
    k_in = (tap_off[:, None] + elem * chans[None, :]).reshape(-1)
    a_index = f["a"] + pix[:, None] + k_in[None, :]
    if f["b_kmajor"]:
        k_row = (tap[:, None] * (f["c_pitch"] // elem) + chans[None, :]).reshape(-1)
        b_index = f["b"] + k_row[:, None] * f["b_stride"] + elem * b_col[None, :]
    else:
        k_w = (tap[:, None] * f["c_pitch"] + elem * chans[None, :]).reshape(-1)
        b_index = f["b"] + b_col[None, :] * f["b_stride"] + k_w[:, None]
    return a_index, b_index


def operand_bytes(index, elem):
    """Byte addresses of every element of ``index``: shape + (elem,)."""
    return index[..., None] + np.arange(elem, dtype=np.int64)


def read_bf16(spad, index):
    """BF16 elements (little endian) at byte addresses ``index``."""
    size = spad.size
    lo = spad[index % size].astype(np.uint32)
    hi = spad[(index + 1) % size].astype(np.uint32)
    return (lo | (hi << 8)).astype(np.uint16)


def read_fp_operand(spad, index, in_fmt):
    """BF16 bits of the elements at byte addresses ``index`` of an operand
    in ``in_fmt``: BF16 little endian, or FP8 bytes widened to BF16."""
    if in_fmt == d.FMT_BF16:
        return read_bf16(spad, index)
    return fp8_to_bf16(spad[index % spad.size], in_fmt)


def bf16_accumulate(spad, f, kind, k_keep=None):
    """FP32 accumulator bits acc(m, n) of a BF16 or FP8 ARRAY command: exact
    products rounded by ``fl`` and the even/odd partial sums of ``paired_sum``
    over k (MATMUL: k; CONV: (ky, kx, c) in row-major order; DWCONV: the taps
    (ky, kx) of channel n in row-major order). ``f["m"]`` rows are computed
    (the first rows of the descriptor's); ``k_keep``: None or a boolean mask
    over k of the terms taken (a skipped term keeps its partial sum, and the
    parity of the others stays that of their k).  FP8 operands are one byte
    per element, widened to BF16 by ``fp8_to_bf16`` as they are read."""
    fmt = f.get("in_fmt", d.FMT_BF16)  # callers without the field mean BF16
    a_index, b_index = array_index(f, kind, 2 if fmt == d.FMT_BF16 else 1)
    a = read_fp_operand(spad, a_index[:f["m"]], fmt)
    b = read_fp_operand(spad, b_index, fmt)
    taken = (lambda k: True) if k_keep is None else (lambda k: bool(k_keep[k]))
    if kind == "dwconv":
        prods = (bf16_mul(a[:, t, :], b[t][None, :]) if taken(t) else None
                 for t in range(a.shape[1]))
    else:
        prods = (bf16_mul(a[:, k][:, None], b[k][None, :]) if taken(k) else None
                 for k in range(a.shape[1]))
    return paired_sum(prods, (f["m"], f["n"]))


def fp_params(spad, p_addr, n_count):
    """Per-channel (bias word, scale word, B zero point byte) of the records,
    as uint32 bit patterns and the raw byte 9."""
    base = p_addr + 16 * np.arange(n_count, dtype=np.int64)
    raw = spad[(base[:, None] + np.arange(16, dtype=np.int64)[None, :]) % spad.size]
    raw = raw.astype(np.uint32)
    bias = raw[:, 0] | (raw[:, 1] << 8) | (raw[:, 2] << 16) | (raw[:, 3] << 24)
    scale = raw[:, 4] | (raw[:, 5] << 8) | (raw[:, 6] << 16) | (raw[:, 7] << 24)
    return bias.astype(np.uint32), scale.astype(np.uint32), raw[:, 9].astype(np.int64)


def fp_output(acc, bf16_in, bias_en, bias, scale):
    """``v`` of the floating-point output path, FP32 bits [M, N].

    ``bf16_in``: floating-point inputs (BF16 or FP8: an FP32 accumulator and
    an FP32 bias); ``acc``: FP32 bits (BF16 and FP8 inputs) or int32 values
    as int64 (INT8 inputs);
    ``bias`` and ``scale``: per-column uint32 words of the records."""
    if bf16_in:
        f_val = fp32_add(acc, bias[None, :]) if bias_en else np.asarray(acc, dtype=np.uint32)
    else:
        v = np.asarray(acc, dtype=np.int64)
        if bias_en:
            # The bias word is an int32; the sum wraps modulo 2^32.
            v = v + bias.astype(np.int64)[None, :]
            v = ((v + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)
        f_val = int_to_fp32(v)
    return fp32_mul(f_val, scale[None, :])


def store_bytes(v, out_fmt, out_zp, out_signed, clip_en, clip_lo, clip_hi, fmt_codes):
    """Stored bytes [M, N*size] of the output path's ``v`` (FP32 bits);
    ``fmt_codes``: the codes of INT8, INT32, BF16 and FP32 and optionally a
    dict of FP8 output codes to 'e4m3' or 'e5m2' (one byte ``fp8(v)``, the
    zero point, signedness and clip ignored)."""
    int8, int32, bf16, fp32 = fmt_codes[:4]
    fp8_names = fmt_codes[4] if len(fmt_codes) > 4 else {}
    rows = v.shape[0]
    if out_fmt in fp8_names:
        return fp32_to_fp8(v, fp8_names[out_fmt]).reshape(rows, -1)
    if out_fmt == fp32:
        return np.ascontiguousarray(v.astype("<u4")).view(np.uint8).reshape(rows, -1)
    if out_fmt == bf16:
        return np.ascontiguousarray(fp32_to_bf16(v).astype("<u2")).view(np.uint8).reshape(
            rows, -1)
    q = fp32_to_int(v)
    if out_fmt == int32:
        return np.ascontiguousarray(q.astype("<i4")).view(np.uint8).reshape(rows, -1)
    zp = (out_zp & 0xFF) - (256 if out_signed and out_zp & 0x80 else 0)
    lo, hi = (-128, 127) if out_signed else (0, 255)
    r = np.clip(q + zp, lo, hi)
    if clip_en:

        def val(byte):
            return (byte & 0xFF) - (256 if out_signed and byte & 0x80 else 0)

        r = np.minimum(np.maximum(r, val(clip_lo)), val(clip_hi))
    return (r & 0xFF).astype(np.uint8)


def fp_undetermined(undet, f, kind, elem, out_elem_bytes):
    """Boolean [M, N*size]: output bytes that depend on a not-determined
    operand or used parameter byte; ``elem`` the operand element size."""
    a_index, b_index = array_index(f, kind, elem)
    a_index = a_index[:f["m"]]
    size = undet.size
    a_bad = undet[operand_bytes(a_index, elem) % size].any(axis=-1)
    b_bad = undet[operand_bytes(b_index, elem) % size].any(axis=-1)
    if kind == "dwconv":
        out = a_bad.any(axis=1) | b_bad.any(axis=0)[None, :]
    else:
        out = a_bad.any(axis=1)[:, None] | b_bad.any(axis=0)[None, :]
    used = [4, 5, 6, 7, 9]
    if f["bias_en"]:
        used += [0, 1, 2, 3]
    p_index = f["p"] + 16 * np.arange(f["n"], dtype=np.int64)[:, None] + np.array(used)[None, :]
    out = out | undet[p_index % size].any(axis=1)[None, :]
    return np.repeat(out, out_elem_bytes, axis=1)
