"""Standalone vector commands of Nuthatch-NPU: VEC and FTAB_LOAD as
Descriptors, jobs and numerics, sections "VECTOR commands", "Function table"
and "Vector numerics", define them.

``vec(...)`` and ``ftab_load(...)`` encode the descriptors; ``FunctionTable``
holds the table words and the loaded bits; ``execute_vec`` and
``execute_ftab_load`` run one command on a scratchpad image. Every FP32
operation is one ``nh_fp`` operation, so results are bit exact; the function
evaluations (exp, recip, rsqrt, silu, gelu) follow the specified formulas
on the loaded table, whatever its contents.
"""

from dataclasses import dataclass, field

import numpy as np

from . import nh_desc as d
from . import nh_fp as fp
from . import nh_numerics

ONE = 0x3F800000
SIZES = {d.VF_INT8: 1, d.VF_INT32: 4, d.VF_BF16: 2, d.VF_FP32: 4}
FMT_NAMES = {"int8": d.VF_INT8, "int32": d.VF_INT32, "bf16": d.VF_BF16, "fp32": d.VF_FP32}
# Output formats: the four element formats and, with OUT_F8, FP8 E4M3 and
# E5M2 (one byte; the effective codes of ``nh_desc.effective_out_fmt``).
OUT_SIZES = {**SIZES, d.OUT_E4M3: 1, d.OUT_E5M2: 1}
OUT_FMT_NAMES = dict(FMT_NAMES, e4m3=d.OUT_E4M3, e5m2=d.OUT_E5M2)
OP_NAMES = {
    "cvt": d.VOP_CVT, "add": d.VOP_ADD, "mul": d.VOP_MUL, "affine": d.VOP_AFFINE,
    "requant": d.VOP_REQUANT, "exp": d.VOP_EXP, "gelu": d.VOP_GELU, "silu": d.VOP_SILU,
    "recip": d.VOP_RECIP, "rsqrt": d.VOP_RSQRT, "rmax": d.VOP_RMAX, "rsum": d.VOP_RSUM,
    "softmax": d.VOP_SOFTMAX, "layernorm": d.VOP_LAYERNORM,
}  # yapf: disable
B_MODES = {None: d.VB_NONE, "none": d.VB_NONE, "tensor": d.VB_TENSOR, "row": d.VB_ROW}
R_EXP2, R_RECIP, R_RSQRT_E, R_RSQRT_O = (d.FTAB_R_EXP2, d.FTAB_R_RECIP, d.FTAB_R_RSQRT_E,
                                         d.FTAB_R_RSQRT_O)
# Regions each OP needs (VECTOR commands, "Regions used").
REGIONS_USED = {
    d.VOP_EXP: 1 << R_EXP2,
    d.VOP_SOFTMAX: (1 << R_EXP2) | (1 << R_RECIP),
    d.VOP_GELU: (1 << R_EXP2) | (1 << R_RECIP),
    d.VOP_SILU: (1 << R_EXP2) | (1 << R_RECIP),
    d.VOP_RECIP: 1 << R_RECIP,
    d.VOP_RSQRT: (1 << R_RSQRT_E) | (1 << R_RSQRT_O),
    d.VOP_LAYERNORM: (1 << R_RSQRT_E) | (1 << R_RSQRT_O),
}
ELEMENTWISE_LIMIT = 0x10  # OP below: elementwise
# The VEC operations the vector unit of this release runs (the vector unit
# page, "VECTOR commands", and the attention sequencer page's four
# sub-operations); every other legal VEC completes with NO_ENGINE.
# TRANSPOSE is a field of these operations, not an operation of its own.
VEC_OPS_BUILT = frozenset({"CVT", "ADD", "MUL", "AFFINE", "REQUANT", "EXP", "RECIP", "RSQRT",
                           "SILU", "GELU", "RMAX", "RSUM", "SOFTMAX", "LAYERNORM",
                           "ATT_P1", "ATT_FLAG", "ATT_P2", "ATT_IMP"})


def _code(value, names):
    return names[value.lower()] if isinstance(value, str) else int(value)


def f32_bits(value):
    """FP32 bits of a Python float or of bits given as an int."""
    if isinstance(value, (int, np.integer)):
        return int(value) & 0xFFFFFFFF
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def vec(job, op, rows, cols, a, a_stride, c, c_stride, a_fmt="fp32", out_fmt="fp32",
        b=0, b_stride=0, b_fmt="fp32", b_mode=None, p=0, a_signed=False, b_signed=False,
        out_signed=False, pcol=False, clip=None, transpose=False, scale=1.0, bias=0.0,
        out_zp=0, qclip=None, **hdr):
    """A VEC descriptor. ``op``, the formats and ``b_mode`` take names or
    codes; ``clip`` is None or the FP32 pair (lo, hi) (REQUANT: ``qclip``,
    bytes in the output's signedness); ``scale`` and ``bias`` are floats or
    FP32 bits (LAYERNORM: INV_N and EPS)."""
    w = d.words_of(d.opcode_only(d.OP_VEC, job, **hdr))
    cw = d.VEC_CTRL_WORD
    d.set_field(w, cw, d.VEC_OP, _code(op, OP_NAMES), "op")
    d.set_field(w, cw, d.VEC_A_FMT, _code(a_fmt, FMT_NAMES), "a_fmt")
    d.set_field(w, cw, d.VEC_B_FMT, _code(b_fmt, FMT_NAMES), "b_fmt")
    d.set_out_fmt(w, cw, d.VEC_OUT_FMT, _code(out_fmt, OUT_FMT_NAMES))
    d.set_field(w, cw, d.VEC_A_SIGNED, int(bool(a_signed)))
    d.set_field(w, cw, d.VEC_B_SIGNED, int(bool(b_signed)))
    d.set_field(w, cw, d.VEC_OUT_SIGNED, int(bool(out_signed)))
    d.set_field(w, cw, d.VEC_B_MODE, B_MODES[b_mode] if b_mode is None or isinstance(
        b_mode, str) else int(b_mode), "b_mode")
    d.set_field(w, cw, d.VEC_PCOL, int(bool(pcol)))
    is_requant = _code(op, OP_NAMES) == d.VOP_REQUANT
    d.set_field(w, cw, d.VEC_CLIP_EN, int(clip is not None or (is_requant and qclip is not None)))
    d.set_field(w, cw, d.VEC_TRANSPOSE, int(bool(transpose)))
    d.set_field(w, d.VEC_SIZE_WORD, d.VEC_ROWS, rows, "rows")
    d.set_field(w, d.VEC_SIZE_WORD, d.VEC_COLS, cols, "cols")
    w[d.VEC_A_ADDR_WORD] = a
    w[d.VEC_A_STRIDE_WORD] = a_stride
    w[d.VEC_B_ADDR_WORD] = b
    w[d.VEC_B_STRIDE_WORD] = b_stride
    w[d.VEC_C_ADDR_WORD] = c
    w[d.VEC_C_STRIDE_WORD] = c_stride
    w[d.VEC_P_ADDR_WORD] = p
    w[d.VEC_SCALE_WORD] = f32_bits(scale)
    w[d.VEC_BIAS_WORD] = f32_bits(bias)
    if clip is not None:
        w[d.VEC_CLIP_LO_WORD] = f32_bits(clip[0])
        w[d.VEC_CLIP_HI_WORD] = f32_bits(clip[1])
    d.set_field(w, d.VEC_Q_WORD, d.VEC_OUT_ZP, out_zp & 0xFF, "out_zp")
    if qclip is not None:
        d.set_field(w, d.VEC_Q_WORD, d.VEC_QCLIP_LO, qclip[0] & 0xFF, "qclip_lo")
        d.set_field(w, d.VEC_Q_WORD, d.VEC_QCLIP_HI, qclip[1] & 0xFF, "qclip_hi")
    return d.raw(w)


def ftab_load(job, regions, addr, **hdr):
    """An FTAB_LOAD descriptor: ``regions`` the mask, ``addr`` the image."""
    w = d.words_of(d.opcode_only(d.OP_FTAB_LOAD, job, **hdr))
    d.set_field(w, d.FTL_CTRL_WORD, d.FTL_REGIONS, regions, "regions")
    w[d.FTL_ADDR_WORD] = addr
    return d.raw(w)


def decode_vec(words):
    cw = words[d.VEC_CTRL_WORD]
    g = lambda rng: d.get_field(words, d.VEC_CTRL_WORD, rng)
    q = lambda rng: d.get_field(words, d.VEC_Q_WORD, rng)
    return dict(
        op=g(d.VEC_OP), a_fmt=g(d.VEC_A_FMT), b_fmt=g(d.VEC_B_FMT),
        out_fmt=d.effective_out_fmt(words, d.VEC_CTRL_WORD, d.VEC_OUT_FMT),
        a_signed=g(d.VEC_A_SIGNED), b_signed=g(d.VEC_B_SIGNED), out_signed=g(d.VEC_OUT_SIGNED),
        b_mode=g(d.VEC_B_MODE), pcol=g(d.VEC_PCOL), clip_en=g(d.VEC_CLIP_EN),
        transpose=g(d.VEC_TRANSPOSE), ctrl_rsvd=cw >> d.VEC_CTRL_RSVD_LSB,
        rows=d.get_field(words, d.VEC_SIZE_WORD, d.VEC_ROWS),
        cols=d.get_field(words, d.VEC_SIZE_WORD, d.VEC_COLS),
        a=words[d.VEC_A_ADDR_WORD], a_stride=words[d.VEC_A_STRIDE_WORD],
        b=words[d.VEC_B_ADDR_WORD], b_stride=words[d.VEC_B_STRIDE_WORD],
        c=words[d.VEC_C_ADDR_WORD], c_stride=words[d.VEC_C_STRIDE_WORD],
        p=words[d.VEC_P_ADDR_WORD], scale=words[d.VEC_SCALE_WORD], bias=words[d.VEC_BIAS_WORD],
        clip_lo=words[d.VEC_CLIP_LO_WORD], clip_hi=words[d.VEC_CLIP_HI_WORD],
        out_zp=q(d.VEC_OUT_ZP), qclip_lo=q(d.VEC_QCLIP_LO), qclip_hi=q(d.VEC_QCLIP_HI),
        q_rsvd=words[d.VEC_Q_WORD] >> d.VEC_Q_RSVD_LSB,
    )  # yapf: disable


def kl_reader_bits(words):
    """True when w1 sets KL_TOKENS or KL_HEADS (a descriptor error on VEC and
    FTAB_LOAD, which read no keep-list slot)."""
    return bool(d.get_field(words, 1, d.HDR_KL_TOKENS) or d.get_field(words, 1, d.HDR_KL_HEADS))


def check_vec(f):
    """True when a VEC descriptor body is legal (VECTOR commands,
    "Descriptor errors"). Every address is checked; a stride only when its
    operand is used (B with B_MODE 1)."""
    op = f["op"]
    if op not in OP_NAMES.values() or f["ctrl_rsvd"] or f["q_rsvd"]:
        return False
    if f["rows"] == 0 or f["cols"] == 0 or f["b_mode"] == 3:
        return False
    two = op in (d.VOP_ADD, d.VOP_MUL)
    if two != (f["b_mode"] != d.VB_NONE):
        return False
    if f["pcol"] and op != d.VOP_AFFINE:
        return False
    if op == d.VOP_REQUANT and (f["a_fmt"] != d.VF_INT32 or f["out_fmt"] != d.VF_INT8):
        return False  # also OUT_F8 on REQUANT
    if f["out_fmt"] not in OUT_SIZES:
        return False  # OUT_F8 with OUT_FMT 2 or 3
    if any(f[name] % 8 for name in ("a", "b", "c", "p", "a_stride", "c_stride")):
        return False
    if f["b_mode"] == d.VB_TENSOR and f["b_stride"] % 8:
        return False
    return True


def vec_footprint(f):
    """(address, length) ranges a legal VEC may write."""
    size = OUT_SIZES[f["out_fmt"]]
    cols = 1 if f["op"] in (d.VOP_RMAX, d.VOP_RSUM) else f["cols"]
    rows = f["rows"]
    if f["transpose"]:
        return [(f["c"] + c * f["c_stride"], rows * size) for c in range(cols)]
    return [(f["c"] + r * f["c_stride"], cols * size) for r in range(rows)]


# ------------------------------------------------------------ function table


@dataclass
class FunctionTable:
    """The function table: 256 words, a loaded bit per region, a mark per
    region whose contents came from bytes the model does not determine
    (``indet``: results that use it are not determined) and one per region
    whose loaded state an aborted FTAB_LOAD left unknown (``unknown``: a VEC
    that needs it raises ``NotModelled``)."""

    words: np.ndarray = field(default_factory=lambda: np.zeros(d.FTAB_WORDS, dtype=np.uint64))
    loaded: list = field(default_factory=lambda: [False] * d.FTAB_REGIONS)
    indet: list = field(default_factory=lambda: [False] * d.FTAB_REGIONS)
    unknown: list = field(default_factory=lambda: [False] * d.FTAB_REGIONS)

    def reset(self):
        self.words[:] = 0
        self.loaded = [False] * d.FTAB_REGIONS
        self.indet = [False] * d.FTAB_REGIONS
        self.unknown = [False] * d.FTAB_REGIONS

    def abort_load(self, regions):
        """An FTAB_LOAD of an aborted job may or may not have completed."""
        for g in range(d.FTAB_REGIONS):
            if regions >> g & 1:
                self.unknown[g] = True

    def coeffs(self, region):
        w = self.words[region * d.FTAB_SEGS:(region + 1) * d.FTAB_SEGS]
        return (w & 0xFFFFFFFF).astype(np.uint32), (w >> 32).astype(np.uint32)


def load_image(table, spad, regions, addr):
    """Copy the packed image of the selected regions into the table."""
    j = 0
    for g in range(d.FTAB_REGIONS):
        if not regions >> g & 1:
            continue
        base = addr + 8 * d.FTAB_SEGS * j
        idx = (base + np.arange(8 * d.FTAB_SEGS, dtype=np.int64)) % spad.size
        raw = spad[idx].reshape(d.FTAB_SEGS, 8).astype(np.uint64)
        words = np.zeros(d.FTAB_SEGS, dtype=np.uint64)
        for byte in range(8):
            words |= raw[:, byte] << np.uint64(8 * byte)
        table.words[g * d.FTAB_SEGS:(g + 1) * d.FTAB_SEGS] = words
        j += 1


def image_bytes(words):
    """Scratchpad bytes of an image of 64-bit table words."""
    return np.asarray(words, dtype="<u8").tobytes()


# ------------------------------------------------------------ functions


def lookup(table, region, frac):
    """``T_g(F) = fl(c0_i + fl(c1_i * tau))``, ``i = F >> 17``, ``tau = (F mod
    2^17) / 2^17`` (exact in FP32)."""
    frac = np.asarray(frac, dtype=np.int64)
    c0, c1 = table.coeffs(region)
    seg = frac >> d.FTAB_TAU_BITS
    tau = fp.round_f64((frac & ((1 << d.FTAB_TAU_BITS) - 1)).astype(np.float64)
                       * 2.0**-d.FTAB_TAU_BITS)
    return fp.fp32_add(c0[seg], fp.fp32_mul(c1[seg], tau))


def scale2(y, k):
    """``fl(y * 2^k)``, exact apart from overflow and flush to zero."""
    with np.errstate(all="ignore"):
        return fp.round_f64(np.ldexp(fp.to_f64(y), np.asarray(k, dtype=np.int64)))


def neg(x):
    """Exact negation (NaN stays NaN)."""
    return (fp.daz(x) ^ fp.FP32_SIGN).astype(np.uint32)


def _fields(x):
    x = fp.daz(x).astype(np.int64)
    return x >> 31 & 1, (x >> 23 & 0xFF) - 127, x & 0x7FFFFF


def f_exp(table, x):
    x = fp.daz(x)
    nan = fp.is_nan(x)
    t = fp.fp32_mul(x, np.full(x.shape, d.FP32_LOG2E, dtype=np.uint32))
    tf = fp.to_f64(t)
    with np.errstate(all="ignore"):
        big = tf >= 128
        small = tf < -126
        safe = np.where(big | small | np.isnan(tf), 0.0, tf)
        tt = np.floor(safe * 2.0**23).astype(np.int64)
    k = tt >> 23
    frac = tt - (k << 23)
    out = scale2(lookup(table, R_EXP2, frac), k)
    out = np.where(big, fp.FP32_INF, out)
    out = np.where(small, 0, out)
    out = np.where(x == fp.FP32_INF, fp.FP32_INF, out)
    out = np.where(x == (fp.FP32_INF | fp.FP32_SIGN), 0, out)
    return np.where(nan, fp.FP32_QNAN, out).astype(np.uint32)


def f_recip(table, x):
    x = fp.daz(x)
    sign, exp, frac = _fields(x)
    mag = scale2(lookup(table, R_RECIP, frac), -exp)
    out = np.where(fp.is_nan(mag), fp.FP32_QNAN, mag ^ (sign.astype(np.uint32) << 31))
    zero = (x & 0x7FFFFFFF) == 0
    inf = (x & 0x7FFFFFFF) == fp.FP32_INF
    out = np.where(zero, fp.FP32_INF | (x & fp.FP32_SIGN), out)
    out = np.where(inf, x & fp.FP32_SIGN, out)
    return np.where(fp.is_nan(x), fp.FP32_QNAN, out).astype(np.uint32)


def f_rsqrt(table, x):
    x = fp.daz(x)
    _, exp, frac = _fields(x)
    even = exp % 2 == 0
    e_val = scale2(lookup(table, R_RSQRT_E, frac), -(exp // 2))
    o_val = scale2(lookup(table, R_RSQRT_O, frac), -((exp - 1) // 2))
    out = np.where(even, e_val, o_val)
    out = np.where(x == 0, fp.FP32_INF, out)
    out = np.where(x == fp.FP32_SIGN, fp.FP32_INF | fp.FP32_SIGN, out)
    out = np.where(x == fp.FP32_INF, 0, out)
    negative = ((x & fp.FP32_SIGN) != 0) & (x != fp.FP32_SIGN)
    return np.where(fp.is_nan(x) | negative, fp.FP32_QNAN, out).astype(np.uint32)


def _sigmoid_mul(table, x, z):
    """``fl(x * recip(fl(1 + exp(fl(-z)))))``."""
    e = f_exp(table, neg(z))
    den = fp.fp32_add(np.full(e.shape, ONE, dtype=np.uint32), e)
    return fp.fp32_mul(x, f_recip(table, den))


def f_silu(table, x):
    x = fp.daz(x)
    out = _sigmoid_mul(table, x, x)
    return np.where(x == (fp.FP32_INF | fp.FP32_SIGN), fp.FP32_SIGN, out).astype(np.uint32)


def f_gelu(table, x):
    x = fp.daz(x)
    q = fp.fp32_mul(x, x)
    c1 = np.full(x.shape, d.FP32_GELU_C1, dtype=np.uint32)
    c2 = np.full(x.shape, d.FP32_GELU_C2, dtype=np.uint32)
    a = fp.fp32_add(c1, fp.fp32_mul(c2, q))
    z = fp.fp32_mul(x, a)
    out = _sigmoid_mul(table, x, z)
    return np.where(x == (fp.FP32_INF | fp.FP32_SIGN), fp.FP32_SIGN, out).astype(np.uint32)


# ------------------------------------------------------------ order and reductions


def order_key(x):
    """Integers ordered as FP32 values with -0 < +0 (NaN not handled)."""
    x = fp.daz(x).astype(np.int64)
    mag = x & 0x7FFFFFFF
    return np.where(x >> 31 & 1, -mag - 1, mag)


def row_max(x):
    """``max`` over axis 1: -0 < +0, NaN if any element is NaN."""
    x = fp.daz(x)
    idx = np.argmax(order_key(x), axis=1)
    out = x[np.arange(x.shape[0]), idx]
    return np.where(fp.is_nan(x).any(axis=1), fp.FP32_QNAN, out).astype(np.uint32)


def row_sum(x, lanes):
    """The row sum of "Vector numerics" over axis 1: ``4N`` partial sums
    taken in turn, combined per lane, then a pairwise tree over the lanes."""
    rows, n = x.shape
    depth = d.VEC_RED_DEPTH
    width = depth * lanes
    part = np.zeros((rows, width), dtype=np.uint32)
    for c0 in range(0, n, width):
        blk = x[:, c0:c0 + width]
        part[:, :blk.shape[1]] = fp.fp32_add(part[:, :blk.shape[1]], blk)
    if depth != 4:
        raise NotImplementedError("the lane combination is specified for a depth of 4")
    lane = fp.fp32_add(fp.fp32_add(part[:, 0:lanes], part[:, lanes:2 * lanes]),
                       fp.fp32_add(part[:, 2 * lanes:3 * lanes], part[:, 3 * lanes:4 * lanes]))
    while lane.shape[1] > 1:
        lane = fp.fp32_add(lane[:, 0::2], lane[:, 1::2])
    return lane[:, 0]


# ------------------------------------------------------------ operands and output


def _addr(base, stride, rows, cols, size):
    r = np.arange(rows, dtype=np.int64)[:, None]
    c = np.arange(cols, dtype=np.int64)[None, :]
    return base + r * stride + c * size


def _read_int(spad, addr, size):
    idx = addr[..., None] + np.arange(size, dtype=np.int64)
    raw = spad[idx % spad.size].astype(np.int64)
    val = np.zeros(addr.shape, dtype=np.int64)
    for byte in range(size):
        val |= raw[..., byte] << (8 * byte)
    return val


def read_fp(spad, addr, fmt, signed):
    """Operand elements after input conversion, as FP32 bits."""
    raw = _read_int(spad, addr, SIZES[fmt])
    if fmt == d.VF_INT8:
        return fp.int_to_fp32(nh_numerics.as_signed8(raw, signed))
    if fmt == d.VF_INT32:
        return fp.int_to_fp32(np.where(raw >= 1 << 31, raw - (1 << 32), raw))
    if fmt == d.VF_BF16:
        return fp.daz(fp.bf16_to_fp32(raw))
    return fp.daz(raw)


def clip(t, lo, hi):
    """``t1 = lo if t < lo else t``, then ``hi if t1 > hi else t1``, under the
    FP32 order with -0 < +0 and a comparison with a NaN operand false (a NaN
    ``t`` stays NaN, a NaN bound never replaces ``t``; lo above hi gives
    hi)."""
    t = fp.daz(t)
    lo = fp.daz(np.uint32(lo))
    hi = fp.daz(np.uint32(hi))
    t_nan = fp.is_nan(t)
    below = ~t_nan & ~fp.is_nan(lo) & (order_key(t) < order_key(lo))
    t1 = np.where(below, lo, t)
    above = ~fp.is_nan(t1) & ~fp.is_nan(hi) & (order_key(t1) > order_key(hi))
    out = np.where(above, hi, t1)
    return np.where(t_nan, fp.FP32_QNAN, out).astype(np.uint32)


def output_bytes(t, f):
    """Stored bytes [R, C, size] of the output stage (FP32 bits ``t``)."""
    if f["clip_en"]:
        t = clip(t, f["clip_lo"], f["clip_hi"])
    fmt = f["out_fmt"]
    if fmt == d.VF_FP32:
        vals, size = fp.daz(t).astype(np.int64), 4
    elif fmt == d.VF_BF16:
        vals, size = fp.fp32_to_bf16(t).astype(np.int64), 2
    elif fmt == d.VF_INT32:
        vals, size = fp.fp32_to_int(t) & 0xFFFFFFFF, 4
    elif fmt in d.OUT_FP8_NAMES:
        # OUT_F8: fp8(t), one byte (OUT_ZP and OUT_SIGNED ignored).
        vals, size = fp.fp32_to_fp8(t, d.OUT_FP8_NAMES[fmt]).astype(np.int64), 1
    else:
        zp = nh_numerics.byte_value(f["out_zp"], f["out_signed"])
        lo, hi = (-128, 127) if f["out_signed"] else (0, 255)
        vals, size = np.clip(fp.fp32_to_int(t) + zp, lo, hi) & 0xFF, 1
    out = np.zeros(t.shape + (size,), dtype=np.uint8)
    for byte in range(size):
        out[..., byte] = (vals >> (8 * byte)) & 0xFF
    return out


def _fp32_pairs(spad, p_addr, cols):
    """FP32 pairs of the columns at ``P_ADDR + 8c``: (first, second) words."""
    base = p_addr + 8 * np.arange(cols, dtype=np.int64)
    first = _read_int(spad, base, 4).astype(np.uint32)
    second = _read_int(spad, base + 4, 4).astype(np.uint32)
    return fp.daz(first), fp.daz(second)


def _requant(spad, f, addr):
    raw = _read_int(spad, addr, 4)
    x = np.where(raw >= 1 << 31, raw - (1 << 32), raw)
    bias, mult, shift, _ = nh_numerics.params(spad, f["p"], f["cols"], False)
    v = nh_numerics.wrap32(x + bias[None, :])
    out = nh_numerics.requantize(v, mult, shift, f["out_zp"], f["out_signed"], f["clip_en"],
                                 f["qclip_lo"], f["qclip_hi"])
    return out[..., None]


@dataclass
class VecResult:
    status: int
    src: int = None
    info: int = 0
    info_specified: bool = True


def _read_ranges(f):
    """(address array, size) of every operand a legal VEC reads, P records
    as byte ranges."""
    rows, cols, op = f["rows"], f["cols"], f["op"]
    a_size = SIZES[f["a_fmt"]]
    reads = [(_addr(f["a"], f["a_stride"], rows, cols, a_size), a_size)]
    if f["b_mode"] == d.VB_TENSOR:
        size = SIZES[f["b_fmt"]]
        reads.append((_addr(f["b"], f["b_stride"], rows, cols, size), size))
    elif f["b_mode"] == d.VB_ROW:
        size = SIZES[f["b_fmt"]]
        reads.append((_addr(f["b"], 0, 1, cols, size), size))
    if op == d.VOP_REQUANT:
        reads.append((f["p"] + 16 * np.arange(cols, dtype=np.int64), 16))
    elif (op == d.VOP_AFFINE and f["pcol"]) or op == d.VOP_LAYERNORM:
        reads.append((f["p"] + 8 * np.arange(cols, dtype=np.int64), 8))
    return reads


def op_built(operations, name):
    """True when the OP called ``name`` (upper case, as in the Function
    table of VECTOR commands) runs under ``operations``: a bool (every OP or
    none) or a collection of the names of the OPs built."""
    if isinstance(operations, bool):
        return operations
    return name.upper() in {n.upper() for n in operations}


OP_CODE_NAMES = {code: name.upper() for name, code in OP_NAMES.items()}


def execute_vec(spad, undet, table, words, lanes, operations=True):
    """Run one VEC on the scratchpad image (and its not-determined mask);
    returns a ``VecResult``. ``lanes`` is VEC_LANES of the configuration.
    ``operations``: True (every OP runs), False (a vector unit with the
    descriptor checks and the function table but no VEC operations) or the
    names of the OPs built (``VEC_OPS_BUILT`` for this release). A legal VEC
    whose regions are loaded and whose OP is not built completes with
    NO_ENGINE and writes nothing."""
    f = decode_vec(words)
    if not check_vec(f) or kl_reader_bits(words):
        # The vector unit's DESC event: opcode and the queue slot (not modelled).
        return VecResult(d.ST_DESC_ERR, d.FLT_DESC, d.OP_VEC, info_specified=False)
    op = f["op"]
    need = REGIONS_USED.get(op, 0)
    missing = sum(1 << g for g in range(d.FTAB_REGIONS) if need >> g & 1 and not table.loaded[g])
    unknown = any(need >> g & 1 and table.unknown[g] for g in range(d.FTAB_REGIONS))
    if unknown:
        from .nh_checks import NotModelled
        raise NotModelled("VEC on a function-table region whose state an abort left unknown")
    if missing:
        # Info: missing regions, OP and the queue slot (bits 19:16, not modelled).
        return VecResult(d.ST_FTAB, d.FLT_FTAB, missing | (op << 8), info_specified=False)
    if not op_built(operations, OP_CODE_NAMES[op]):
        return VecResult(d.ST_NO_ENGINE, d.FLT_DESC, d.OP_VEC, info_specified=False)
    rows, cols = f["rows"], f["cols"]
    a_addr = _addr(f["a"], f["a_stride"], rows, cols, SIZES[f["a_fmt"]])
    if op == d.VOP_REQUANT:
        out = _requant(spad, f, a_addr)
    else:
        x = read_fp(spad, a_addr, f["a_fmt"], f["a_signed"])
        t = _compute(spad, table, f, x, lanes)
        out = output_bytes(t, f)
    # Determinacy: every byte written depends on every byte read (coarse).
    bad = any(undet[(addr[..., None] + np.arange(size)) % spad.size].any()
              for addr, size in _read_ranges(f))
    bad = bad or any(need >> g & 1 and table.indet[g] for g in range(d.FTAB_REGIONS))
    _store(spad, undet, f, out, bad)
    return VecResult(d.ST_OK)


def _compute(spad, table, f, x, lanes):
    op, rows, cols = f["op"], f["rows"], f["cols"]
    if op in (d.VOP_ADD, d.VOP_MUL):
        size = SIZES[f["b_fmt"]]
        stride = f["b_stride"] if f["b_mode"] == d.VB_TENSOR else 0
        y = read_fp(spad, _addr(f["b"], stride, rows, cols, size), f["b_fmt"], f["b_signed"])
        return fp.fp32_add(x, y) if op == d.VOP_ADD else fp.fp32_mul(x, y)
    if op == d.VOP_CVT:
        return x
    if op == d.VOP_AFFINE:
        if f["pcol"]:
            s, b = _fp32_pairs(spad, f["p"], cols)
            s, b = s[None, :], b[None, :]
        else:
            s = np.uint32(f["scale"])
            b = np.uint32(f["bias"])
        return fp.fp32_add(fp.fp32_mul(x, s), b)
    funcs = {d.VOP_EXP: f_exp, d.VOP_GELU: f_gelu, d.VOP_SILU: f_silu, d.VOP_RECIP: f_recip,
             d.VOP_RSQRT: f_rsqrt}
    if op in funcs:
        return funcs[op](table, x)
    if op == d.VOP_RMAX:
        return row_max(x)[:, None]
    if op == d.VOP_RSUM:
        return row_sum(x, lanes)[:, None]
    if op == d.VOP_SOFTMAX:
        s = fp.fp32_mul(np.full(x.shape, f["scale"], dtype=np.uint32), x)
        m = row_max(s)
        e = f_exp(table, fp.fp32_add(s, neg(m)[:, None]))
        rl = f_recip(table, row_sum(e, lanes))
        return fp.fp32_mul(e, rl[:, None])
    if op == d.VOP_LAYERNORM:
        inv_n = np.uint32(f["scale"])
        mu = fp.fp32_mul(row_sum(x, lanes), inv_n)
        dev = fp.fp32_add(x, neg(mu)[:, None])
        var = fp.fp32_mul(row_sum(fp.fp32_mul(dev, dev), lanes), inv_n)
        rs = f_rsqrt(table, fp.fp32_add(var, np.uint32(f["bias"])))
        gamma, beta = _fp32_pairs(spad, f["p"], cols)
        return fp.fp32_add(fp.fp32_mul(fp.fp32_mul(dev, rs[:, None]), gamma[None, :]),
                           beta[None, :])
    raise AssertionError(op)


def _store(spad, undet, f, out, bad):
    rows, cols, size = out.shape
    r = np.arange(rows, dtype=np.int64)[:, None, None]
    c = np.arange(cols, dtype=np.int64)[None, :, None]
    byte = np.arange(size, dtype=np.int64)[None, None, :]
    if f["transpose"]:
        addr = f["c"] + c * f["c_stride"] + r * size + byte
    else:
        addr = f["c"] + r * f["c_stride"] + c * size + byte
    idx = (addr % spad.size).reshape(-1)
    spad[idx] = out.reshape(-1)
    undet[idx] = bad


def execute_ftab_load(spad, undet, table, words):
    """Run one FTAB_LOAD; returns a ``VecResult``."""
    regions = d.get_field(words, d.FTL_CTRL_WORD, d.FTL_REGIONS)
    rsvd = words[d.FTL_CTRL_WORD] >> d.FTL_CTRL_RSVD_LSB
    addr = words[d.FTL_ADDR_WORD]
    if regions == 0 or rsvd or addr % 8 or kl_reader_bits(words):
        return VecResult(d.ST_DESC_ERR, d.FLT_DESC, d.OP_FTAB_LOAD, info_specified=False)
    count = bin(regions).count("1")
    idx = (addr + np.arange(8 * d.FTAB_SEGS * count, dtype=np.int64)) % spad.size
    bad = bool(undet[idx].any())
    load_image(table, spad, regions, addr)
    for g in range(d.FTAB_REGIONS):
        if regions >> g & 1:
            table.loaded[g] = True
            table.indet[g] = bad
            table.unknown[g] = False
    return VecResult(d.ST_OK)


def ftab_load_regions(words):
    """Regions of a legal FTAB_LOAD (for the footprint of an aborted job)."""
    regions = d.get_field(words, d.FTL_CTRL_WORD, d.FTL_REGIONS)
    rsvd = words[d.FTL_CTRL_WORD] >> d.FTL_CTRL_RSVD_LSB
    if regions == 0 or rsvd or words[d.FTL_ADDR_WORD] % 8 or kl_reader_bits(words):
        return 0
    return regions
