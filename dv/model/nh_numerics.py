"""ARRAY numerics of Nuthatch-NPU: operand addressing, INT32 accumulation and
the post-processing of Descriptors, jobs and numerics, section Numerics.

All functions work on a scratchpad image given as a uint8 NumPy array;
scratchpad byte addresses wrap modulo its size.  Accumulators are exact and
wrap modulo 2^32 (returned as int64 holding int32 values).
"""

import numpy as np

from . import nh_desc as d

INT32_MOD = 1 << 32


def wrap32(values):
    """Two's-complement wrap of integers to int32 (as int64)."""
    values = np.asarray(values, dtype=np.int64)
    return ((values + (1 << 31)) & (INT32_MOD - 1)) - (1 << 31)


def as_signed8(values, signed):
    """Byte values (uint8) interpreted in a signedness, as int64."""
    values = np.asarray(values, dtype=np.int64)
    if signed:
        return np.where(values >= 128, values - 256, values)
    return values


def byte_value(byte, signed):
    """One byte interpreted in a signedness (Python int)."""
    byte &= 0xFF
    return byte - 256 if signed and byte >= 128 else byte


def _gather(spad, index):
    return spad[np.asarray(index, dtype=np.int64) % spad.size].astype(np.int64)


def int4(f):
    """True for an ARRAY command with INT4 weights (IN_FMT INT4)."""
    return f.get("in_fmt") == d.FMT_INT4


def b_channel(f, n_idx):
    """Byte column of output channel ``n`` in the INT8 formulas of B: the
    channel itself, or with INT4 weights the packed channel ``n >> 1``
    (Descriptors, jobs and numerics, "INT4 weights")."""
    return n_idx >> 1 if int4(f) else n_idx


def b_values(raw, f):
    """Weights b(k,n) from the bytes ``raw`` that the B index gives, with
    channels n on the last axis: INT8 bytes in B's signedness, or with INT4
    weights nibble ``n & 1`` of each byte (bits 3:0 for even n, 7:4 for odd
    n) in B's signedness."""
    raw = np.asarray(raw, dtype=np.int64)
    if not int4(f):
        return as_signed8(raw, f["b_signed"])
    shift = 4 * (np.arange(raw.shape[-1], dtype=np.int64) & 1)
    nib = (raw >> shift) & 15
    if f["b_signed"]:
        return np.where(nib >= 8, nib - 16, nib)
    return nib


def b_zero_point(raw9, f):
    """B zero points from record byte 9: the byte in B's signedness, or with
    INT4 weights its bits 3:0 in B's signedness (bits 7:4 ignored)."""
    raw9 = np.asarray(raw9, dtype=np.int64)
    if not int4(f):
        return as_signed8(raw9, f["b_signed"])
    nib = raw9 & 15
    return np.where(nib >= 8, nib - 16, nib) if f["b_signed"] else nib


def params(spad, p_addr, n_count, b_signed, f=None):
    """Per-channel (bias, mult, shift, b_zp) arrays from the parameter
    records (``f`` the command's fields: INT4 weights take a 4-bit zero
    point)."""
    base = p_addr + 16 * np.arange(n_count, dtype=np.int64)
    raw = _gather(spad, base[:, None] + np.arange(16, dtype=np.int64)[None, :])
    bias = raw[:, 0] | (raw[:, 1] << 8) | (raw[:, 2] << 16) | (raw[:, 3] << 24)
    mult = raw[:, 4] | (raw[:, 5] << 8) | (raw[:, 6] << 16) | (raw[:, 7] << 24)
    bias = np.where(bias >= (1 << 31), bias - INT32_MOD, bias)
    mult = np.where(mult >= (1 << 31), mult - INT32_MOD, mult)
    shift = raw[:, 8]
    b_zp = b_zero_point(raw[:, 9], dict(f or {}, b_signed=b_signed))
    return bias, mult, shift, b_zp


def _exact_matmul(a_diff, b_diff):
    """Exact integer product of 9-bit difference matrices.

    Every product is below 2^16 in magnitude and K is below 2^16, so every
    partial sum is an integer below 2^32 and float64 (53-bit mantissa) is
    exact whatever the summation order.
    """
    prod = a_diff.astype(np.float64) @ b_diff.astype(np.float64)
    return prod.astype(np.int64)


def matmul_index(f):
    """Scratchpad byte addresses (unwrapped) of a(m,k) [M, K] and b(k,n) [K, N]."""
    m_idx = np.arange(f["m"], dtype=np.int64)
    k_idx = np.arange(f["k"], dtype=np.int64)
    n_idx = np.arange(f["n"], dtype=np.int64)
    if f["a_kmajor"]:
        a_index = f["a"] + k_idx[None, :] * f["a_stride"] + m_idx[:, None]
    else:
        a_index = f["a"] + m_idx[:, None] * f["a_stride"] + k_idx[None, :]
    b_col = b_channel(f, n_idx)
    if f["b_kmajor"]:
        b_index = f["b"] + k_idx[:, None] * f["b_stride"] + b_col[None, :]
    else:
        b_index = f["b"] + b_col[None, :] * f["b_stride"] + k_idx[:, None]
    return a_index, b_index


def _pixel_base(f):
    """Input offset of the kernel origin of every output pixel m (BATCH x OH x OW)."""
    img = np.arange(f["batch"], dtype=np.int64)
    oy = np.arange(f["oh"], dtype=np.int64)
    ox = np.arange(f["ow"], dtype=np.int64)
    base = (
        img[:, None, None] * f["img_stride"]
        + (oy * f["sh"])[None, :, None] * f["a_stride"]
        + (ox * f["sw"])[None, None, :] * f["c_pitch"]
    )
    return base.reshape(-1)


def _tap_offsets(f):
    """(input offset, weight pixel index) of every kernel tap (ky, kx), row-major."""
    ky = np.arange(f["kh"], dtype=np.int64)
    kx = np.arange(f["kw"], dtype=np.int64)
    offset = (ky * f["dh"])[:, None] * f["a_stride"] + (kx * f["dw"])[None, :] * f["c_pitch"]
    tap = ky[:, None] * f["kw"] + kx[None, :]
    return offset.reshape(-1), tap.reshape(-1)


def conv_index(f):
    """Addresses of a(m,k) [M, K] and b(k,n) [K, N] for CONV, k = (ky, kx, c)."""
    chans = np.arange(f["k"], dtype=np.int64)
    offset, tap = _tap_offsets(f)
    k_in = (offset[:, None] + chans[None, :]).reshape(-1)
    k_w = (tap[:, None] * f["c_pitch"] + chans[None, :]).reshape(-1)
    a_index = f["a"] + _pixel_base(f)[:, None] + k_in[None, :]
    b_col = b_channel(f, np.arange(f["n"], dtype=np.int64))
    if f["b_kmajor"]:
        b_index = f["b"] + k_w[:, None] * f["b_stride"] + b_col[None, :]
    else:
        b_index = f["b"] + b_col[None, :] * f["b_stride"] + k_w[:, None]
    return a_index, b_index


def dwconv_index(f):
    """Addresses of a(m,t,n) [M, T, N] and w(t,n) [T, N] for DWCONV, t = (ky, kx)."""
    chans = np.arange(f["n"], dtype=np.int64)
    offset, tap = _tap_offsets(f)
    a_index = (
        f["a"] + _pixel_base(f)[:, None, None] + offset[None, :, None] + chans[None, None, :]
    )
    w_index = f["b"] + tap[:, None] * f["b_stride"] + b_channel(f, chans)[None, :]
    return a_index, w_index


_INDEX = {"matmul": matmul_index, "conv": conv_index, "dwconv": dwconv_index}


def operand_index(f, opcode_kind):
    """Scratchpad byte addresses (unwrapped) of the A and B operands of an
    INT8 ARRAY command without the mode word's layouts: (A, B) arrays."""
    return _INDEX[opcode_kind](f)


# ---------------------------------------------------------------------------
# MATMUL mode word: grouped MATMUL and nibble-plane A (Descriptors, jobs and
# numerics, ARRAY "MATMUL mode word")
# ---------------------------------------------------------------------------


def mode_active(f, opcode_kind):
    """True for a MATMUL whose mode word changes the operands (GROUPED or a
    nibble-plane A); C_TRANS alone changes only where the output goes."""
    return opcode_kind == "matmul" and bool(f.get("grouped") or f.get("a_plane"))


def mode_a_index(f):
    """Scratchpad byte address [M, K] of each a(m,k) under the mode word
    (row-major A; a nibble plane holds element k in byte k >> 1)."""
    m_idx = np.arange(f["m"], dtype=np.int64)
    k_idx = np.arange(f["k"], dtype=np.int64)
    if f.get("a_gkmajor"):
        # a(m, n*GROUP_K + j) = A[j*A_stride + n*A_GSTRIDE + m].
        grp, j = k_idx // f["group_k"], k_idx % f["group_k"]
        return (f["a"] + (j * f["a_stride"] + grp * f["a_gstride"])[None, :]
                + m_idx[:, None])
    col = k_idx >> 1 if f["a_plane"] else k_idx
    return f["a"] + m_idx[:, None] * f["a_stride"] + col[None, :]


def mode_a_values(spad, f):
    """a(m,k) [M, K] as int64: INT8 bytes in A's signedness, or nibble
    elements (bits 3:0 for even k, 7:4 for odd k): 16 times the signed
    nibble for the high plane, the unsigned nibble for the low plane."""
    raw = _gather(spad, mode_a_index(f))
    if not f["a_plane"]:
        return as_signed8(raw, f["a_signed"])
    shift = 4 * (np.arange(f["k"], dtype=np.int64) & 1)
    nib = (raw >> shift[None, :]) & 15
    if f["a_plane"] == d.A_PLANE_HI:
        nib = 16 * np.where(nib >= 8, nib - 16, nib)
    return nib


def mode_b_index(f):
    """Scratchpad byte address [K] of B[k] of a grouped MATMUL (one vector
    of N*GROUP_K elements), or [K, N] of b(k,n) otherwise."""
    if f["grouped"]:
        k_idx = np.arange(f["k"], dtype=np.int64)
        if f.get("b_gstride"):
            # b(n*GROUP_K + j, n) = B[n*B_stride + j].
            return f["b"] + (k_idx // f["group_k"]) * f["b_stride"] + k_idx % f["group_k"]
        return f["b"] + k_idx
    return matmul_index(f)[1]


def acc_index(f):
    """Scratchpad byte address [M, N] of the INT32 partial that ACC_C adds
    to acc(m, n): ``ACC + n*ACC_STRIDE + 4m`` with C_TRANS, else ``ACC +
    m*ACC_STRIDE + 4n``."""
    m_idx = np.arange(f["m"], dtype=np.int64)[:, None]
    n_idx = np.arange(f["n"], dtype=np.int64)[None, :]
    if f["c_trans"]:
        return f["acc"] + n_idx * f["acc_stride"] + 4 * m_idx
    return f["acc"] + m_idx * f["acc_stride"] + 4 * n_idx


def acc_partial(spad, f):
    """The INT32 partials [M, N] (int64) of a MATMUL with ACC_C."""
    idx = acc_index(f)[..., None] + np.arange(4, dtype=np.int64)
    raw = _gather(spad, idx)
    val = raw[..., 0] | (raw[..., 1] << 8) | (raw[..., 2] << 16) | (raw[..., 3] << 24)
    return np.where(val >= (1 << 31), val - INT32_MOD, val)


def mode_accumulate(spad, f, b_zp, k_keep=None):
    """INT32 accumulators of a MATMUL with GROUPED or a nibble-plane A:
    GROUPED sums over k in [n*GROUP_K, (n+1)*GROUP_K) only, with b(k,n) =
    B[k]; every difference is exact and the sum wraps modulo 2^32."""
    a_zp = 0 if f["a_plane"] else byte_value(f["a_zp"], f["a_signed"])
    a_val = mode_a_values(spad, f)
    if k_keep is not None:
        a_val = np.where(k_keep[None, :], a_val, a_zp)
    if f["grouped"]:
        group = np.arange(f["k"], dtype=np.int64) // f["group_k"]
        b_val = as_signed8(_gather(spad, mode_b_index(f)), f["b_signed"])
        prod = (a_val - a_zp) * (b_val - b_zp[group])[None, :]
        acc = prod.reshape(f["m"], f["n"], f["group_k"]).sum(axis=2)
    else:
        b_val = as_signed8(_gather(spad, mode_b_index(f)), f["b_signed"])
        acc = _exact_matmul(a_val - a_zp, b_val - b_zp[None, :])
    if f.get("acc_c"):
        # acc' = wrap32(acc + partial), before the output path.
        acc = acc + acc_partial(spad, f)
    return wrap32(acc)


def mode_operands_undetermined(undet, f):
    """Boolean [M, N]: outputs of a mode-word MATMUL that read a
    not-determined A or B byte."""
    size = undet.size
    a_bad = undet[mode_a_index(f) % size].any(axis=1)
    b_index = mode_b_index(f) % size
    if f["grouped"]:
        b_bad = undet[b_index].reshape(f["n"], f["group_k"]).any(axis=1)
    else:
        b_bad = undet[b_index].any(axis=0)
    out = a_bad[:, None] | b_bad[None, :]
    if f.get("acc_c"):
        idx = (acc_index(f)[..., None] + np.arange(4, dtype=np.int64)) % size
        out = out | undet[idx].any(axis=2)
    return out


def accumulate(spad, f, opcode_kind, b_zp, k_keep=None):
    """INT32 accumulators acc(m, n) (int64 array holding int32 values).

    ``opcode_kind``: 'matmul', 'conv' or 'dwconv'; ``f`` the decoded fields
    with ``m`` the number of output rows (the first ``m`` of the
    descriptor's rows: a keep list's COUNT); ``k_keep``: None or a boolean
    mask over k of the terms taken (MATMUL head mask HM_K).
    """
    if mode_active(f, opcode_kind):
        return mode_accumulate(spad, f, b_zp, k_keep)
    a_zp = byte_value(f["a_zp"], f["a_signed"])
    a_index, b_index = _INDEX[opcode_kind](f)
    a_index = a_index[:f["m"]]
    a_val = as_signed8(_gather(spad, a_index), f["a_signed"])
    b_val = b_values(_gather(spad, b_index), f)
    if k_keep is not None:
        # A skipped term contributes nothing: its A difference is taken as 0.
        a_val = np.where(k_keep[None, :], a_val, a_zp)
    if opcode_kind == "dwconv":
        acc = np.einsum("mtn,tn->mn", a_val - a_zp, b_val - b_zp[None, :])
    else:
        acc = _exact_matmul(a_val - a_zp, b_val - b_zp[None, :])
    return wrap32(acc)


def output_undetermined(undet, f, opcode_kind):
    """Boolean [M, N]: output elements that depend on a not-determined
    operand byte or parameter byte (``undet``: the scratchpad's mask)."""
    size = undet.size
    if mode_active(f, opcode_kind):
        out = mode_operands_undetermined(undet, f)
    else:
        a_index, b_index = _INDEX[opcode_kind](f)
        a_index = a_index[:f["m"]]
        a_bad = undet[a_index % size]
        b_bad = undet[b_index % size]
        if opcode_kind == "dwconv":
            out = a_bad.any(axis=1) | b_bad.any(axis=0)[None, :]
        else:
            out = a_bad.any(axis=1)[:, None] | b_bad.any(axis=0)[None, :]
    used = [9]  # B zero point
    if f["bias_en"]:
        used += [0, 1, 2, 3]
    if f["out_fmt"] != d.OUT_INT32:
        used += [4, 5, 6, 7, 8]
    p_index = f["p"] + 16 * np.arange(f["n"], dtype=np.int64)[:, None] + np.array(used)[None, :]
    return out | undet[p_index % size].any(axis=1)[None, :]


def requantize(v, mult, shift, out_zp, out_signed, clip_en, clip_lo, clip_hi):
    """INT8 output bytes from int32 values ``v`` (M x N) and per-column parameters.

    p = v * mult (exact, |p| < 2^62); s = 31 + shift;
    q = (p + 2^(s-1)) >> s (arithmetic); r = q + out_zp; saturate to the
    output range; clip if enabled; the low byte is stored.
    """
    v = np.asarray(v, dtype=np.int64)
    mult = np.asarray(mult, dtype=np.int64)
    s = 31 + np.asarray(shift, dtype=np.int64)
    # A shift byte above 31 lies outside the specification; shifts of 63 or
    # more are evaluated with Python integers so that NumPy never overflows.
    if np.any(s >= 63):
        q = np.empty(v.shape, dtype=np.int64)
        for (row, col), value in np.ndenumerate(v):
            sh = int(s[col])
            exact = (int(value) * int(mult[col]) + (1 << (sh - 1))) >> sh
            q[row, col] = max(-(1 << 40), min(1 << 40, exact))
    else:
        p = v * mult[None, :]
        q = (p + (np.int64(1) << (s - 1))[None, :]) >> s[None, :]
    zp = byte_value(out_zp, out_signed)
    r = q + zp
    lo, hi = (-128, 127) if out_signed else (0, 255)
    r = np.clip(r, lo, hi)
    if clip_en:
        r = np.maximum(r, byte_value(clip_lo, out_signed))
        r = np.minimum(r, byte_value(clip_hi, out_signed))
    return (r & 0xFF).astype(np.uint8)
