"""ATTN command of Nuthatch-NPU: the attention sequencer's numerics as the
attention sequencer page, sections "Descriptor", "Numerics" and "Work area",
defines them, with the floating-point conventions and the vector numerics
(exp, recip, max) of Descriptors, jobs and numerics.

``compute`` evaluates one command on integer operand arrays and returns every
intermediate (integer scores, scores, flags, running maximum and normalizer,
probabilities, the PV operand, the integer and FP32 outputs, the importance
deltas), bit for bit: every FP32 operation is one ``nh_fp`` operation and
every exp and recip is the vector unit's function-table evaluation on the
loaded table.  ``execute`` runs one descriptor against an ``NpuModel``: the
descriptor errors, the keep-list slot, the memory and scratchpad operands,
the output rows, the importance tables and the layer count.  ``footprint``
marks what an aborted ATTN may have written.

Readings taken where the page leaves a case open (also stated on the page):
a masked key and every key of a row without an unmasked kept key have
``P = +0``, and a chunk whose running maximum stays ``-inf`` leaves ``m`` and
``l`` unchanged; ``Q_ZP`` applies to the nibble-plane sums as to the INT8
sum; reserved descriptor bits and a misaligned WORK or PARAM are descriptor
errors; an ATTN whose exp or recip table region is not loaded completes
with FTAB. The single query's work area is the page's section "Work area"
(its size takes the slot's COUNT, and every per-head region all H heads);
MANY follows the page's section "Many queries (prefill)" (query blocks,
the positions ``[0, n_b)`` of each block, per-row refetch, the importance
orders of the pairs) as far as the configuration's ``attn_many`` builds it;
the rest completes with DESC_ERR. MANY with KV_STREAM (section "Streamed
keys and values (KV_STREAM)") computes the same numerics; only its work
area (``stream_regions``), its descriptor errors (KV_STREAM without MANY,
with NIBBLE or with IMP_EN) and its failing chunk fetches
(``stream_fetch_error``: pairs run one after the other) differ.
"""

import struct
from dataclasses import dataclass

import numpy as np

from . import nh_desc as d
from . import nh_dma_model
from . import nh_fp as fp
from . import nh_vec
from .nh_checks import NotModelled

NEG_INF = 0xFF800000
F255 = 0x437F0000  # 255.0
HEAD_DIMS = (16, 32, 64, 128)
MASK_HEADS = 16  # heads with a HEAD_MASK bit; higher heads are kept
OUT_SIZES = {d.OUT_INT8: 1, d.OUT_BF16: 2}
REGIONS_USED = (1 << nh_vec.R_EXP2) | (1 << nh_vec.R_RECIP)


# ---------------------------------------------------------------- descriptor


def decode(words):
    """Fields of an ATTN descriptor (``words``: its sixteen 32-bit words)."""
    g = d.get_field
    fw = d.ATTN_FLAGS_WORD
    f = {
        "kl_slot": g(words, 1, d.HDR_KL_SLOT),
        "kl_en": bool(g(words, 1, d.HDR_KL_EN)),
        "kl_tokens": bool(g(words, 1, d.HDR_KL_TOKENS)),
        "kl_heads": bool(g(words, 1, d.HDR_KL_HEADS)),
        "many": bool(g(words, fw, d.ATTN_MANY)),
        "causal": bool(g(words, fw, d.ATTN_CAUSAL)),
        "nibble": bool(g(words, fw, d.ATTN_NIBBLE)),
        "imp": bool(g(words, fw, d.ATTN_IMP_EN)),
        "out_fmt": g(words, fw, d.ATTN_OUT_FMT),
        "out_signed": bool(g(words, fw, d.ATTN_OUT_SIGNED)),
        "k_chan": g(words, fw, d.ATTN_K_CHAN),
        "v_chan": g(words, fw, d.ATTN_V_CHAN),
        "h": g(words, d.ATTN_DIM_WORD, d.ATTN_H),
        "dim": g(words, d.ATTN_DIM_WORD, d.ATTN_D),
        "t": g(words, d.ATTN_DIM_WORD, d.ATTN_T),
        "nq": g(words, d.ATTN_QRY_WORD, d.ATTN_NQ),
        "q_pos0": g(words, d.ATTN_QRY_WORD, d.ATTN_Q_POS0),
        "q": words[d.ATTN_Q_WORD],
        "o": words[d.ATTN_O_WORD],
        "o_stride": words[d.ATTN_O_STRIDE_WORD],
        "k": words[d.ATTN_K_LO_WORD] | (g(words, d.ATTN_ADDR_HI_WORD, d.ATTN_K_HI) << 32),
        "v": words[d.ATTN_V_LO_WORD] | (g(words, d.ATTN_ADDR_HI_WORD, d.ATTN_V_HI) << 32),
        "k_lo": words[d.ATTN_KLO_LO_WORD] | (g(words, d.ATTN_ADDR_HI_WORD, d.ATTN_KLO_HI) << 32),
        "k_tstride": g(words, d.ATTN_STRIDE_WORD, d.ATTN_K_TSTRIDE),
        "v_tstride": g(words, d.ATTN_STRIDE_WORD, d.ATTN_V_TSTRIDE),
        "work": words[d.ATTN_WORK_WORD],
        "param": words[d.ATTN_PARAM_WORD],
    }
    f["kv_stream"] = bool(g(words, fw, d.ATTN_KV_STREAM))
    f["rsvd"] = bool(
        (words[fw] & _flags_rsvd_mask()) or (words[d.ATTN_ADDR_HI_WORD] >> 24) or words[15])
    return f


def _flags_rsvd_mask():
    """Reserved bits of word 2 (bits 7 and 31:13): the header's reserved
    ranges less KV_STREAM, which lies in the range of a header written
    before the streamed form."""
    lo, width = d.field_bits(d.ATTN_FLAGS_RSVD)
    mask = ((1 << width) - 1) << lo | 1 << d.ATTN_FLAGS_RSVD7
    return mask & ~(1 << d.ATTN_KV_STREAM)


@dataclass
class AttnParams:
    """The parameter record: FP32 bit patterns and integer zero points."""

    scale: int
    l_thr: int
    out_scale: int
    q_zp: int
    k_zp: int
    v_zp: int
    out_zp: int

    @classmethod
    def from_bytes(cls, data, out_signed):
        scale, l_thr, out_scale = struct.unpack_from("<III", data, 0)
        q_zp, k_zp, v_zp = struct.unpack_from("<bbb", data, d.ATTN_PAR_Q_ZP)
        out_zp = struct.unpack_from("<b" if out_signed else "<B", data, d.ATTN_PAR_OUT_ZP)[0]
        return cls(scale, l_thr, out_scale, q_zp, k_zp, v_zp, out_zp)


def chunk_rows(cfg, many=False):
    """``R = ARRAY_ROWS``: positions per numeric chunk of pass 1, in both
    modes (one vector of the vector unit's lanes); ``many`` is kept for the
    callers' signature."""
    return cfg.array_rows


def query_block(cfg):
    """``QB = ARRAY_ROWS``: queries per block of MANY."""
    return cfg.array_rows


def _round_up(x, n):
    return -(-x // n) * n


def fetch_rows(cfg):
    """``RC = max(ARRAY_ROWS, 8)``: kept tokens per fetch chunk."""
    return max(cfg.array_rows, 8)


K_ROW_PAD = 8  # bytes after each K buffer row: KS = EK + 8


def k_row_bytes(f):
    """``EK``: bytes per token of one K fetch (``E``, or ``E/2`` with
    NIBBLE, one plane)."""
    e = f["h"] * f["dim"]
    return e // 2 if f["nibble"] else e


def k_row_stride(f):
    """``KS = EK + 8``: the scratchpad row stride of the K buffers (K(c)
    writes its token rows and A(c) reads them with this stride; buffer ``b``
    starts at ``b*RC*KS``)."""
    return k_row_bytes(f) + K_ROW_PAD


def work_regions(f, cfg, n_kept, h_kept=None):
    """(name, offset, size) of the single query's work-area regions
    (attention sequencer page, "Work area"), offsets from WORK, each at the
    next multiple of 64 bytes, in the page's order; regions of size 0 take
    no space.  ``n_kept`` is ``T'`` (the slot's COUNT with KL_TOKENS, else
    T); every per-head region has a row for each of the H heads, pruned or
    not, so ``h_kept`` does not enter (kept for the callers' signature).
    MANY has a work area of its own (``many_regions``)."""
    if f["many"] and f.get("kv_stream"):
        return stream_regions(f, cfg)
    if f["many"]:
        return many_regions(f, cfg, n_kept)
    rc = fetch_rows(cfg)
    h, dim = f["h"], f["dim"]
    e = h * dim
    tp = max(-(-n_kept // rc), 1) * rc
    sizes = [
        ("k", 2 * rc * k_row_stride(f)),
        ("v", 2 * rc * e),
        ("score", 4 * h * tp),
        ("low_score", 4 * tp if f["nibble"] else 0),
        ("state", 8 * h),
        ("p", h * tp),
        ("o_partial", 4 * h * dim),
        ("records", 32 * h),
    ]
    out = []
    off = 0
    for name, size in sizes:
        if size:
            off = _round_up(off, d.ATTN_WORK_ALIGN)
            out.append((name, off, size))
            off += size
    return out


def _layout(sizes):
    out = []
    off = 0
    for name, size in sizes:
        if size:
            off = _round_up(off, d.ATTN_WORK_ALIGN)
            out.append((name, off, size))
            off += size
    return out


def many_regions(f, cfg, n_kept):
    """(name, offset, size) of the MANY work area (attention sequencer page,
    "Many queries (prefill)"), offsets from WORK, each at the next multiple
    of 64 bytes, in the page's order; ``n_kept`` is ``T'``."""
    rc = fetch_rows(cfg)
    qb = query_block(cfg)
    h, dim = f["h"], f["dim"]
    e = h * dim
    nc = -(-n_kept // rc)
    tp = max(nc, 1) * rc
    nib = f["nibble"]
    return _layout([
        ("k", nc * rc * k_row_stride(f)),
        ("v", nc * rc * e),
        ("score", 2 * 4 * qb * tp),
        ("state", 2 * 8 * qb),
        ("p", 2 * qb * tp),
        ("records", 16 * qb + 16 * dim + (16 * h if nib else 0)),
        ("delta", 4 * tp if f["imp"] else 0),
        ("low_plane", nc * rc * (dim // 2) if nib else 0),
        ("low_score", 4 * tp if nib else 0),
    ])


def stream_width(cfg):
    """``SW = 3*RC``: positions per row of the streamed form's score and P
    buffers (two chunks in flight and the third offset of a merged causal
    step)."""
    return 3 * fetch_rows(cfg)


def stream_regions(f, cfg):
    """(name, offset, size) of the streamed work area of MANY with KV_STREAM
    (attention sequencer page, "Streamed keys and values (KV_STREAM)"),
    offsets from WORK, each at the next multiple of 64 bytes, in the page's
    order: it depends on D, RC and QB only (``KR = D + 8``)."""
    rc = fetch_rows(cfg)
    qb = query_block(cfg)
    dim = f["dim"]
    sw = stream_width(cfg)
    return _layout([
        ("k", 2 * rc * (dim + K_ROW_PAD)),
        ("v", 2 * rc * dim),
        ("score", 4 * qb * sw),
        ("state", 8 * qb),
        ("p", qb * sw),
        ("records", 32 * qb),
        ("o_partial", 4 * qb * dim),
    ])


def work_bytes(f, cfg, n_kept, h_kept=None):
    """Bytes from WORK to the end of the last region."""
    regions = work_regions(f, cfg, n_kept, h_kept)
    return regions[-1][1] + regions[-1][2] if regions else 0


def out_size(f):
    return OUT_SIZES.get(f["out_fmt"], 1)


def check_static(f, cfg):
    """The descriptor errors that need neither the parameter record nor the
    slot: True when the fields are legal."""
    spad = cfg.spad_bytes
    if f["rsvd"]:
        return False
    if not 1 <= f["h"] <= cfg.max_heads or f["dim"] not in HEAD_DIMS:
        return False
    if not 1 <= f["t"] <= cfg.max_tokens or f["nq"] == 0:
        return False
    if not f["many"] and (f["nq"] > 1 or f["causal"] or f.get("kv_stream")):
        return False
    if f.get("kv_stream") and (f["nibble"] or f["imp"]):
        # Not built in the streamed form: descriptor errors.
        return False
    if f["nibble"] and f["k_lo"] == 0:
        return False
    if f["k_chan"] == f["v_chan"] or f["out_fmt"] not in OUT_SIZES:
        return False
    if (f["kl_tokens"] or f["kl_heads"]) and not f["kl_en"]:
        return False
    row = f["h"] * f["dim"]
    if f["q"] + f["nq"] * row > spad:
        return False
    if f["o"] + (f["nq"] - 1) * f["o_stride"] + row * out_size(f) > spad:
        return False
    if f["param"] % d.ATTN_PARAM_ALIGN or f["param"] + d.ATTN_PARAM_BYTES > spad:
        return False
    if f["work"] % d.ATTN_WORK_ALIGN:
        return False
    # The array's operand and output addresses are whole words.
    if f["q"] % 8 or f["o"] % 8 or f["o_stride"] % 8:
        return False
    return True


# ---------------------------------------------------------------- numerics


def fsub(a, b):
    """``fl(a - b)`` (the negation is exact)."""
    return fp.fp32_add(a, nh_vec.neg(b))


def fmax(a, b):
    """Element-wise ``max`` of the vector unit (-0 < +0, NaN wins)."""
    return nh_vec.row_max(np.stack([np.asarray(a, np.uint32), np.asarray(b, np.uint32)], axis=1))


def tree_sum(x):
    """Pairwise tree sum over axis 1 (a power of two): position ``2i`` left
    of ``2i + 1`` at every level, each add ``fl``."""
    while x.shape[1] > 1:
        x = fp.fp32_add(x[:, 0::2], x[:, 1::2])
    return x[:, 0]


def pass1(table, s, r):
    """Running maximum and normalizer of every row of ``s`` (FP32 bits
    [rows, n]) over chunks of ``r`` positions; returns (m, l)."""
    rows, n = s.shape
    m = np.full(rows, NEG_INF, dtype=np.uint32)
    l_sum = np.zeros(rows, dtype=np.uint32)
    for c0 in range(0, n, r):
        blk = s[:, c0:c0 + r]
        m_new = fmax(m, nh_vec.row_max(blk))
        live = m_new != NEG_INF
        e = np.zeros((rows, r), dtype=np.uint32)  # positions past the list: +0
        e[:, :blk.shape[1]] = nh_vec.f_exp(table, fsub(blk, m_new[:, None]))
        cs = tree_sum(e)
        rescale = nh_vec.f_exp(table, fsub(m, m_new))
        l_new = fp.fp32_add(fp.fp32_mul(l_sum, rescale), cs)
        # A chunk whose maximum is still -inf (every score so far masked)
        # leaves the row's state as it was.
        l_sum = np.where(live, l_new, l_sum).astype(np.uint32)
        m = np.where(live, m_new, m).astype(np.uint32)
    return m, l_sum


def pass2(table, s, m, l_sum, masked):
    """(P, pq) of every row: ``P = fl(exp(fl(s - m)) * recip(l))``, ``pq =
    u8(fl(P * 255))``; masked keys and rows without an unmasked key get +0."""
    r = nh_vec.f_recip(table, l_sum)
    e = nh_vec.f_exp(table, fsub(s, m[:, None]))
    p = fp.fp32_mul(e, r[:, None])
    p = np.where(masked | (m == NEG_INF)[:, None], 0, p).astype(np.uint32)
    f255 = np.full(p.shape, F255, dtype=np.uint32)
    pq = fp.fp32_to_int(fp.fp32_mul(p, f255), 0, 255).astype(np.uint8)
    return p, pq


def fp32_gt(a, b):
    """FP32 ``a > b`` (False with a NaN)."""
    return fp.to_f64(a) > fp.to_f64(b)


@dataclass
class AttnResult:
    """Intermediates of one command, rows ``(h', q)`` over the kept heads in
    ascending order: ``si``, ``s``, ``p``, ``pq`` [H', NQ, n] over the kept
    tokens; ``flags``, ``m``, ``l`` [H', NQ]; ``oi``, ``o`` [H', NQ, D];
    ``tok_delta`` [n]; ``head_delta`` [H'].  ``s`` are the scores pass 2
    used (the recomputed ones for flagged rows); ``m_hi`` and ``l_hi`` the
    high-plane pass-1 state (NIBBLE); ``head_updates`` (MANY) the values
    added to each kept head's score in the order the table sees them."""

    si: np.ndarray
    s: np.ndarray
    flags: np.ndarray
    m: np.ndarray
    l: np.ndarray  # noqa: E741 - the specification's name
    m_hi: np.ndarray
    l_hi: np.ndarray
    p: np.ndarray
    pq: np.ndarray
    oi: np.ndarray
    o: np.ndarray
    tok_delta: np.ndarray
    head_delta: np.ndarray
    head_updates: object = None


def causal_mask(tokens, nq, q_pos0, causal):
    """[NQ, n]: key ``t`` masked for query ``q`` when ``t > Q_POS0 + q``."""
    tokens = np.asarray(tokens, dtype=np.int64)
    if not causal:
        return np.zeros((nq, tokens.size), dtype=bool)
    return tokens[None, :] > (q_pos0 + np.arange(nq, dtype=np.int64))[:, None]


def compute(table, params, qv, v, tokens, heads, r, k=None, k_hi=None, k_lo=None,
            causal=False, q_pos0=0):
    """One ATTN on integer arrays: ``qv`` [NQ, H, D], ``v`` and the keys
    (``k``, or the planes ``k_hi`` in -8..7 and ``k_lo`` in 0..15) [T, H, D];
    ``tokens`` and ``heads`` the kept indices (ascending); ``r`` the chunk
    size; ``params`` an ``AttnParams``.  Returns an ``AttnResult``."""
    tokens = np.asarray(tokens, dtype=np.int64)
    heads = np.asarray(heads, dtype=np.int64)
    nq = qv.shape[0]
    n = tokens.size
    hk = heads.size
    qd = qv[:, heads, :].astype(np.int64) - params.q_zp  # [NQ, H', D]

    def qk(keys, zp):
        kk = keys[tokens][:, heads, :].astype(np.int64) - zp  # [n, H', D]
        return np.einsum("thd,qhd->hqt", kk, qd)

    masked = np.broadcast_to(causal_mask(tokens, nq, q_pos0, causal)[None], (hk, nq, n))
    masked = masked.reshape(hk * nq, n)

    def scores(si):
        s = fp.fp32_mul(fp.int_to_fp32(si.reshape(hk * nq, n)),
                        np.full((hk * nq, n), params.scale, dtype=np.uint32))
        return np.where(masked, NEG_INF, s).astype(np.uint32)

    nibble = k is None
    if nibble:
        hi = qk(k_hi, 0)
        lo = qk(k_lo, 0)
        si_hi = 16 * hi
        s_hi = scores(si_hi)
        m_hi, l_hi = pass1(table, s_hi, r)
        flags = fp32_gt(l_hi, np.full(l_hi.shape, params.l_thr, dtype=np.uint32))
        si_full = 16 * hi + lo
        s_full = scores(si_full)
        m, l_sum = m_hi.copy(), l_hi.copy()
        if flags.any():
            m[flags], l_sum[flags] = pass1(table, s_full[flags], r)
        s = np.where(flags[:, None], s_full, s_hi).astype(np.uint32)
        si = np.where(flags.reshape(hk, nq)[..., None], si_full, si_hi)
    else:
        si = qk(k, params.k_zp)
        s = scores(si)
        m, l_sum = pass1(table, s, r)
        m_hi, l_hi = m, l_sum
        flags = np.zeros(hk * nq, dtype=bool)
    p, pq = pass2(table, s, m, l_sum, masked)
    vv = v[tokens][:, heads, :].astype(np.int64) - params.v_zp  # [n, H', D]
    pq3 = pq.reshape(hk, nq, n).astype(np.int64)
    oi = np.einsum("hqt,thd->hqd", pq3, vv)
    o = fp.fp32_mul(fp.int_to_fp32(oi), np.full(oi.shape, params.out_scale, dtype=np.uint32))
    p3 = p.reshape(hk, nq, n)
    # Token importance: heads ascending, queries ascending within a head.
    tok_delta = np.zeros(n, dtype=np.uint32)
    for hh in range(hk):
        for qq in range(nq):
            tok_delta = fp.fp32_add(tok_delta, p3[hh, qq])
    # Head importance: queries ascending, dimensions ascending within a query.
    head_delta = np.zeros(hk, dtype=np.uint32)
    mag = (o & 0x7FFFFFFF).astype(np.uint32)
    for qq in range(nq):
        for dd in range(o.shape[2]):
            head_delta = fp.fp32_add(head_delta, mag[:, qq, dd])

    def rows(x):
        return x.reshape(hk, nq)

    return AttnResult(si=si, s=s.reshape(hk, nq, n), flags=rows(flags), m=rows(m), l=rows(l_sum),
                      m_hi=rows(m_hi), l_hi=rows(l_hi), p=p3, pq=pq3.astype(np.uint8), oi=oi,
                      o=o, tok_delta=tok_delta, head_delta=head_delta)


def many_blocks(nq, n_kept, q_pos0, causal, qb):
    """(q0, QB_b, n_b) of every query block of a MANY command: block ``b``
    holds queries ``q0 = b*QB`` to ``q0 + QB_b - 1``; its keys are the list
    positions ``[0, n_b)``, ``n_b = T'`` or, with CAUSAL, ``min(T', Q_POS0 +
    q0 + QB_b)``."""
    out = []
    for q0 in range(0, nq, qb):
        qbb = min(qb, nq - q0)
        nb = min(n_kept, q_pos0 + q0 + qbb) if causal else n_kept
        out.append((q0, qbb, nb))
    return out


def compute_many(table, params, qv, v, tokens, heads, cfg, causal=False, q_pos0=0, k=None,
                 k_hi=None, k_lo=None):
    """One MANY ATTN on integer arrays (the arguments of ``compute``; ``cfg``
    the configuration), as the page's section "Many queries (prefill)"
    defines it: query ``q`` has the list position ``Q_POS0 + q``; per block
    of ``QB`` queries the rows run over the block's positions ``[0, n_b)`` in
    numeric chunks of ``R`` from position 0 (positions at or after ``n_b`` do
    not exist for the block: their ``P`` and ``pq`` are 0, ``s`` is -inf);
    a flagged (query, head) row is recomputed on its own.  The importance
    orders: ``tok_delta`` adds ``P`` for the pairs (block, kept head) in walk
    order and the block's queries ascending, over the pairs whose ``n_b`` is
    above the position; ``head_updates[i]`` lists, in the order the table
    sees them, the values added to the score of kept head ``i``: for each of
    its pairs the ``D`` sums over the block's queries (a flagged row adds
    +0), then one sum over ``d`` per flagged row of the pair, in row order.
    ``head_delta`` is their sum in that order from +0 (for reports only)."""
    tokens = np.asarray(tokens, dtype=np.int64)
    heads = np.asarray(heads, dtype=np.int64)
    nq, n, hk = qv.shape[0], tokens.size, heads.size
    dim = v.shape[2]
    r = chunk_rows(cfg, True)
    nibble = k is None
    gathered = {"v": v[tokens]}
    if nibble:
        gathered.update(k_hi=k_hi[tokens], k_lo=k_lo[tokens])
    else:
        gathered["k"] = k[tokens]
    shape = (hk, nq, n)
    out = dict(si=np.zeros(shape, np.int64), s=np.full(shape, NEG_INF, np.uint32),
               p=np.zeros(shape, np.uint32), pq=np.zeros(shape, np.uint8),
               flags=np.zeros((hk, nq), bool), m=np.zeros((hk, nq), np.uint32),
               l=np.zeros((hk, nq), np.uint32), m_hi=np.zeros((hk, nq), np.uint32),
               l_hi=np.zeros((hk, nq), np.uint32), oi=np.zeros((hk, nq, dim), np.int64),
               o=np.zeros((hk, nq, dim), np.uint32))
    tok_delta = np.zeros(n, dtype=np.uint32)
    head_updates = [[] for _ in range(hk)]
    for q0, qbb, nb in many_blocks(nq, n, q_pos0, causal, query_block(cfg)):
        rows = slice(q0, q0 + qbb)
        keys = {name: arr[:nb] for name, arr in gathered.items() if name != "v"}
        # Positions are list positions: the block's keys are positions
        # 0..n_b-1 and the causal rule compares them with Q_POS0 + q.
        res = compute(table, params, qv[rows], gathered["v"][:nb], np.arange(nb), heads, r,
                      causal=causal, q_pos0=q_pos0 + q0, **keys)
        for name in ("si", "s", "p", "pq"):
            out[name][:, rows, :nb] = getattr(res, name)
        for name in ("flags", "m", "l", "m_hi", "l_hi", "oi", "o"):
            out[name][:, rows] = getattr(res, name)
        mag = (res.o & 0x7FFFFFFF).astype(np.uint32)
        for i in range(hk):
            for qq in range(qbb):
                tok_delta[:nb] = fp.fp32_add(tok_delta[:nb], res.p[i, qq])
            flagged = res.flags[i]
            cs = np.zeros(dim, dtype=np.uint32)
            for qq in range(qbb):
                # A flagged row's PV output is zero (its pq are 0 in the
                # pair's P2): it adds +0 here and its own update follows.
                cs = fp.fp32_add(cs, np.where(flagged[qq], 0, mag[i, qq]).astype(np.uint32))
            head_updates[i] += [np.uint32(x) for x in cs]
            for qq in np.flatnonzero(flagged):
                acc = np.uint32(0)
                for dd in range(dim):
                    acc = fp.fp32_add(acc, mag[i, qq, dd])
                head_updates[i].append(np.uint32(acc))
    head_delta = np.zeros(hk, dtype=np.uint32)
    for i in range(hk):
        for x in head_updates[i]:
            head_delta[i] = fp.fp32_add(head_delta[i], x)
    return AttnResult(tok_delta=tok_delta, head_delta=head_delta,
                      head_updates=[np.array(u, dtype=np.uint32) for u in head_updates], **out)


def store_bytes(o, out_fmt, out_signed, out_zp):
    """Stored bytes of FP32 outputs ``o`` [..., D]: [..., D * size]."""
    if out_fmt == d.OUT_BF16:
        b = fp.fp32_to_bf16(o).astype("<u2")
        return b.view(np.uint8).reshape(o.shape[:-1] + (2 * o.shape[-1],))
    lo, hi = (-128, 127) if out_signed else (0, 255)
    r = np.clip(fp.fp32_to_int(o) + out_zp, lo, hi)
    return (r & 0xFF).astype(np.uint8)


# ---------------------------------------------------------------- operands


def split_planes(k):
    """The nibble planes of INT8 keys: ``k = 16 * hi + lo``, hi signed."""
    k = np.asarray(k, dtype=np.int64)
    return k >> 4, k & 15


def pack_planes(k):
    """Memory bytes of the two planes of INT8 keys ``k`` [T, H, D] with token
    rows of ``H*D/2`` bytes (even element in bits 3:0)."""
    hi, lo = split_planes(k)
    t = k.shape[0]

    def pack(x):
        e = (x.reshape(t, -1) & 15).astype(np.uint8)
        return (e[:, 0::2] | (e[:, 1::2] << 4)).astype(np.uint8)

    return pack(hi), pack(lo)


def _gather(mem, base, tstride, tokens, width):
    idx = base + tokens[:, None] * tstride + np.arange(width, dtype=np.int64)[None, :]
    return idx, mem[idx]


def _planes_of(raw, h, dim):
    """Signed high or unsigned low nibble elements [n, H, D] of packed rows."""
    e = np.empty((raw.shape[0], 2 * raw.shape[1]), dtype=np.int64)
    e[:, 0::2] = raw & 15
    e[:, 1::2] = raw >> 4
    return e.reshape(raw.shape[0], h, dim)


# ---------------------------------------------------------------- NpuModel hook


def reserved_classes(words):
    """Issue classes an ATTN owns while it runs (ARRAY, VECTOR, its two DMA
    channels and ATTN itself)."""
    k_chan = d.get_field(words, d.ATTN_FLAGS_WORD, d.ATTN_K_CHAN)
    v_chan = d.get_field(words, d.ATTN_FLAGS_WORD, d.ATTN_V_CHAN)
    return {"ATTN", "ARRAY", "VECTOR", f"DMA{k_chan}", f"DMA{v_chan}"}


def conflicts(entry, older):
    """True when queue entry ``entry`` may not pass the uncompleted older
    entry ``older`` because of an ATTN reservation (either way round)."""
    if entry.issue_class == "ATTN":
        return older.issue_class in reserved_classes(d.words_of(entry.desc))
    if older.issue_class == "ATTN":
        return entry.issue_class in reserved_classes(d.words_of(older.desc))
    return False


def footprint(model, words):
    """Mark what an ATTN of an aborted job may have written: the output rows
    of every head, the work area and, with IMP_EN, the importance tables."""
    f = decode(words)
    if not check_static(f, model.cfg):
        return
    row = f["h"] * f["dim"] * out_size(f)
    for qq in range(f["nq"]):
        model._mark_spad(f["o"] + qq * f["o_stride"], row)
    size = work_bytes(f, model.cfg, f["t"])
    if size:
        model._mark_spad(f["work"], size)
    if f["imp"]:
        model.imp_undet = True


def many_built(cfg, f):
    """True when the configuration's sequencer runs the MANY command ``f``
    (``ModelConfig.attn_many``: False, none; "dense", every MANY command
    but those with NIBBLE or IMP_EN, which the page's release refuses with
    DESC_ERR; True, every one as the page specifies it)."""
    mode = getattr(cfg, "attn_many", False)
    if mode == "dense":
        return not (f["nibble"] or f["imp"])
    return bool(mode)


def _spad_undet(model, idx):
    return bool(model._spad_indet[np.asarray(idx) % model.cfg.spad_bytes].any())


def header_words(model, f):
    """Scratchpad word addresses of the sequencer's reads before any
    sub-command, in read order (attention sequencer page, "Implementation",
    command steps): the slot header with KL_TOKENS or KL_HEADS, then the two
    words of the parameter record."""
    words = []
    if f["kl_en"] and (f["kl_tokens"] or f["kl_heads"]):
        words.append(model.slot_addr(f["kl_slot"]) // 8)
    words += [f["param"] // 8, f["param"] // 8 + 1]
    size = model.cfg.spad_bytes // 8
    return [w % size for w in words]


def header_poison(model, f):
    """The poisoned word among the reads of ``header_words``, or None when
    no word is poisoned and no injection is armed.  A poisoned slot header
    or parameter word ends the command with POISON before any sub-command
    (attention sequencer page, "Descriptor"); the model follows one such
    word when no injection is armed and no other word is poisoned."""
    ecc = model.ecc
    if not ecc.active:
        return None
    reads = header_words(model, f)
    hits = [w for w in reads if w in ecc.poisoned]
    if ecc.armed is not None or len(hits) != 1 or len(ecc.poisoned) != 1:
        raise NotModelled("an ATTN while an injection is armed, or a poisoned word other "
                          "than one slot header or parameter word")
    return hits[0]


def execute(model, words):
    """One ATTN descriptor against ``model`` (an ``NpuModel``): returns
    (status, fault source or None, info, info_specified).  A poisoned slot
    header or parameter word (``header_poison``) gives POISON with the
    word's byte address; the caller raises the scratchpad's SPAD_DBE for
    the read of that word.  The page does not order POISON against the
    checks that follow those reads, so a command that would also fail one
    of them raises NotModelled."""
    cfg = model.cfg
    f = decode(words)
    # The sequencer's DESC event: the opcode in flt_info[7:0], the queue
    # slot (not modelled) in 11:8.
    desc_err = (d.ST_DESC_ERR, d.FLT_DESC, d.OP_ATTN, False)
    if not check_static(f, cfg):
        return desc_err
    poisoned = header_poison(model, f)

    def failed(result):
        if poisoned is not None:
            raise NotModelled("a poisoned ATTN slot header or parameter word in a command "
                              "that fails a later check")
        return result

    par_raw = model.spad_read(f["param"], d.ATTN_PARAM_BYTES)
    if _spad_undet(model, f["param"] + np.arange(d.ATTN_PARAM_BYTES)):
        raise NotModelled("an ATTN parameter record the model does not determine")
    params = AttnParams.from_bytes(par_raw, f["out_signed"])
    if f["nibble"] and params.k_zp != 0:
        return failed(desc_err)
    if f["imp"] and not model.imp.cleared:
        return failed(desc_err)
    tokens = np.arange(f["t"], dtype=np.int64)
    head_mask = None
    if f["kl_en"] and (f["kl_tokens"] or f["kl_heads"]):
        slot = model.slot_addr(f["kl_slot"])
        count, mask = struct.unpack("<HH", model.spad_read(slot, 4))
        if _spad_undet(model, slot + np.arange(d.KL_HDR_BYTES)):
            raise NotModelled("an ATTN keep-list slot the model does not determine")
        if f["kl_heads"]:
            head_mask = mask
        if f["kl_tokens"]:
            if count > f["t"]:
                return failed(desc_err)
            idx = slot + d.KL_HDR_BYTES + np.arange(2 * count)
            if _spad_undet(model, idx):
                raise NotModelled("an ATTN keep list the model does not determine")
            tokens = np.frombuffer(model.spad_read(slot + d.KL_HDR_BYTES, 2 * count),
                                   dtype="<u2").astype(np.int64)
    heads = np.array([h for h in range(f["h"])
                      if head_mask is None or h >= MASK_HEADS or head_mask >> h & 1],
                     dtype=np.int64)
    if f["many"] and f["kl_tokens"] and f["q_pos0"] + f["nq"] > tokens.size:
        # The queries are the kept tokens at list positions Q_POS0 + q.
        return failed(desc_err)
    if f["many"] and f["nibble"] and f["h"] * tokens.size > 0xFFFF:
        return failed(desc_err)
    wsize = work_bytes(f, cfg, tokens.size)
    if f["work"] + wsize > cfg.spad_bytes:
        return failed(desc_err)
    table = model.ftab
    if any(REGIONS_USED >> g & 1 and table.unknown[g] for g in range(d.FTAB_REGIONS)):
        raise NotModelled("ATTN on a function-table region whose state an abort left unknown")
    missing = sum(1 << g for g in range(d.FTAB_REGIONS)
                  if REGIONS_USED >> g & 1 and not table.loaded[g])
    if missing:
        return failed((d.ST_FTAB, d.FLT_FTAB, missing | (d.OP_ATTN << 8), False))
    if f["many"] and not many_built(cfg, f):
        # A MANY path the configuration's sequencer does not build:
        # DESC_ERR once every check above has passed.
        return failed(desc_err)
    if poisoned is not None:
        return (d.ST_POISON, d.FLT_POISON, 8 * poisoned, True)
    if tokens.size and (np.any(np.diff(tokens) <= 0) or tokens[-1] >= f["t"]):
        # Found by the DMA while it reads the list for a chunk: each chunk
        # is a gather window, which checks its own entries and, from chunk
        # 1 on, its first entry against the previous chunk's last, so the
        # chunks together check the whole list.  The column records and
        # fetches of earlier chunks may have been written; the fault event
        # is the DMA's (its MEM field, K or V: which fetch fails first is
        # not fixed, so the info is not specified).
        model._mark_spad(f["work"], wsize)
        if f["many"] and f["kv_stream"]:
            # Streamed: the pairs before the one whose fetch reads the bad
            # entry may have written their O rows.
            _mark_o_rows(model, f)
        return (d.ST_DESC_ERR, d.FLT_DESC, f["k"], False)
    h, dim = f["h"], f["dim"]
    row = h * dim
    q_idx = f["q"] + np.arange(f["nq"] * row, dtype=np.int64)
    if _spad_undet(model, q_idx):
        raise NotModelled("ATTN queries the model does not determine")
    qv = model.spad_np[q_idx].view(np.int8).astype(np.int64).reshape(f["nq"], h, dim)
    reads = []
    mem = model.mem_np
    fetched = tokens
    if f["many"]:
        # Positions at or after n_max (every block's n_b) are not fetched.
        blocks = many_blocks(f["nq"], tokens.size, f["q_pos0"], f["causal"], query_block(cfg))
        fetched = tokens[:blocks[-1][2]]
    if f["nibble"]:
        idx_hi, raw_hi = _gather(mem, f["k"], f["k_tstride"], np.arange(f["t"]), row // 2)
        idx_lo, raw_lo = _gather(mem, f["k_lo"], f["k_tstride"], np.arange(f["t"]), row // 2)
        k_hi = _planes_of(raw_hi.astype(np.int64), h, dim)
        k_hi = np.where(k_hi >= 8, k_hi - 16, k_hi)
        k_lo = _planes_of(raw_lo.astype(np.int64), h, dim)
        keys = {"k_hi": k_hi, "k_lo": k_lo}
        reads += [idx_hi[fetched], idx_lo[fetched]]
    else:
        idx_k = f["k"] + np.arange(f["t"])[:, None] * f["k_tstride"] + np.arange(row)[None, :]
        idx_k = np.minimum(idx_k, cfg.mem_size - 1) if idx_k.size else idx_k
        keys = {"k": mem[idx_k].view(np.int8).astype(np.int64).reshape(f["t"], h, dim)}
        reads.append(idx_k[fetched])
    idx_v = f["v"] + np.arange(f["t"])[:, None] * f["v_tstride"] + np.arange(row)[None, :]
    stream = f["many"] and f["kv_stream"]
    for base, tstride, width in ((f["k"], f["k_tstride"], row // (2 if f["nibble"] else 1)),
                                 (f["v"], f["v_tstride"], row)):
        if not stream and tokens.size and model._error_of(
                base, base + (f["t"] - 1) * tstride + width, False) is not None:
            raise NotModelled("an AXI error on an ATTN fetch")
    low_plane_error = f["nibble"] and tokens.size and model._error_of(
        f["k_lo"], f["k_lo"] + (f["t"] - 1) * f["k_tstride"] + row // 2, False) is not None
    v = mem[np.minimum(idx_v, cfg.mem_size - 1)].view(np.int8).astype(np.int64)
    v = v.reshape(f["t"], h, dim)
    reads.append(idx_v[fetched])
    if any(model._mem_indet[np.minimum(x, cfg.mem_size - 1)].any() for x in reads if x.size):
        raise NotModelled("ATTN keys or values the model does not determine")
    if f["many"]:
        res = compute_many(table, params, qv, v, tokens, heads, cfg, causal=f["causal"],
                           q_pos0=f["q_pos0"], **keys)
    else:
        res = compute(table, params, qv, v, tokens, heads, chunk_rows(cfg),
                      causal=f["causal"], q_pos0=f["q_pos0"], **keys)
    if low_plane_error:
        failed = refetch_error(model, f, tokens, heads, res)
        if failed is not None:
            return failed
    out = store_bytes(res.o, f["out_fmt"], f["out_signed"], params.out_zp)  # [H', NQ, D*size]
    if stream:
        fail = stream_fetch_error(model, f, tokens, heads)
        if fail is not None:
            pairs_done, result = fail
            for _, q0, qbb, _, i, _ in pairs_done:
                _store_o(model, f, out, i, heads[i], range(q0, q0 + qbb))
            if wsize:
                model._mark_spad(f["work"], wsize)
            return result
    for i, hh in enumerate(heads):
        _store_o(model, f, out, i, hh, range(f["nq"]))
    if wsize:
        # The work area's final contents are not specified.
        model._mark_spad(f["work"], wsize)
    if f["imp"]:
        imp = model.imp
        if tokens.size:
            imp.tok[tokens] = fp.fp32_add(imp.tok[tokens], res.tok_delta)
        if res.head_updates is not None:
            # MANY: D table updates per pair (and one per flagged row), in
            # the order the table sees them.
            for i, hh in enumerate(heads):
                for x in res.head_updates[i]:
                    imp.head[hh] = fp.fp32_add(imp.head[hh], x)
        elif heads.size:
            imp.head[heads] = fp.fp32_add(imp.head[heads], res.head_delta)
        imp.l = min(imp.l + 1, 255)
    model.attn_last = res
    return (d.ST_OK, None, None, True)


def _store_o(model, f, out, i, head, queries):
    """O rows ``queries`` of kept head ``head`` (index ``i`` of ``out``)."""
    size = out_size(f)
    dim = f["dim"]
    for qq in queries:
        idx = (f["o"] + qq * f["o_stride"] + head * dim * size
               + np.arange(dim * size, dtype=np.int64)) % model.cfg.spad_bytes
        model.spad_np[idx] = out[i, qq]
        model._spad_indet[idx] = False


def _mark_o_rows(model, f):
    row = f["h"] * f["dim"] * out_size(f)
    for qq in range(f["nq"]):
        model._mark_spad(f["o"] + qq * f["o_stride"], row)


def stream_pairs(f, cfg, n_kept, heads):
    """The pairs of a MANY command in walk order (blocks ascending, kept
    heads ascending within a block): (b, q0, QB_b, n_b, i, h) with ``i``
    the index of kept head ``h``."""
    blocks = many_blocks(f["nq"], n_kept, f["q_pos0"], f["causal"], query_block(cfg))
    return [(b, q0, qbb, nb, i, int(hh)) for b, (q0, qbb, nb) in enumerate(blocks)
            for i, hh in enumerate(heads)]


def stream_fetch_rows(f, cfg, tokens, heads):
    """Memory rows the streamed form reads, per pair in walk order (attention
    sequencer page, "Streamed keys and values (KV_STREAM)", Traffic): for
    pair ``(b, h)`` the dictionary ``k`` (pass 1) and ``v`` of lists of
    (address, D) rows of head ``h`` at the positions ``[0, n_b)``, position
    ``t`` at ``K + token*K_TSTRIDE + h*D`` (V alike), ``token`` the position
    or, with KL_TOKENS, the list entry; pass 2 reads the ``k`` rows again.
    Returns [(pair, rows)]."""
    tokens = np.asarray(tokens, dtype=np.int64)
    dim = f["dim"]
    out = []
    for pair in stream_pairs(f, cfg, tokens.size, heads):
        nb, hh = pair[3], pair[5]
        toks = tokens[:nb]
        out.append((pair, {
            "k": [(f["k"] + int(t) * f["k_tstride"] + hh * dim, dim) for t in toks],
            "v": [(f["v"] + int(t) * f["v_tstride"] + hh * dim, dim) for t in toks]}))
    return out


def stream_fetch_error(model, f, tokens, heads):
    """The failing chunk fetch of a streamed MANY command, or None when every
    burst answers OKAY.  Pairs run one after the other, so the first pair in
    walk order with a failing row fails the command, and every earlier pair
    has written its O rows; that pair's last PV never drains, so its O rows
    and those of the later pairs are not written.  Returns (the earlier
    pairs, (status, fault source, AxADDR, True)): the DMA's event carries
    the failing burst's AxADDR.  Within the failing pair the bursts of K and
    V chunks run on two channels at once, so a pair with more than one
    failing burst is not modelled."""
    cfg = model.cfg
    beat = cfg.beat_bytes
    statuses = {"slverr": (d.ST_AXI_SLVERR, d.FLT_DMA_RD),
                "decerr": (d.ST_AXI_DECERR, d.FLT_DMA_RD),
                "timeout": (d.ST_AXI_TIMEOUT, d.FLT_DMA_TIMEOUT)}
    done = []
    for pair, rows in stream_fetch_rows(f, cfg, tokens, heads):
        bad = {}
        for addr, nbytes in rows["k"] + rows["v"]:
            for burst in nh_dma_model.split_row(addr, nbytes, beat, 255, cfg.max_burst_beats):
                kind = model._error_of(*burst.span(beat), False)
                if kind is not None:
                    bad[burst.axaddr] = kind
        if not bad:
            done.append(pair)
            continue
        if len(bad) != 1:
            raise NotModelled("more than one failing burst in the chunk fetches of one pair "
                              "of a streamed MANY command")
        (axaddr, kind), = bad.items()
        status, src = statuses[kind]
        return done, (status, src, axaddr & ((1 << d.FLT_INFO_W) - 1), True)
    return None


def refetch_bursts(model, f, tokens, head):
    """AXI read bursts of the low-plane refetch of one head (attention
    sequencer page, "Single query (decode)"): a gather of that head's
    ``D/2`` bytes of every kept token in list order, each row split by the
    burst split rule."""
    half = f["dim"] // 2
    out = []
    for t in tokens:
        addr = f["k_lo"] + int(t) * f["k_tstride"] + head * half
        out += nh_dma_model.split_row(addr, half, model.cfg.beat_bytes, 255,
                                      model.cfg.max_burst_beats)
    return out


def refetch_error(model, f, tokens, heads, res):
    """The failed low-plane refetch, or None when every refetch of a
    flagged head answers OKAY.  The flagged heads are refetched in
    ascending order (MANY: the pairs with a flagged row in walk order, each
    over its block's positions ``[0, n_b)``, section "Many queries
    (prefill)"); the first burst that answers an error fails the
    command: the DMA's fault event (its source, the burst's AxADDR), then
    ``NH_FLT_REFETCH`` with ``flt_info = K_LO + h*D/2``, the command's
    status the DMA's.  Nothing more is written: the
    output rows, the work area and (IMP_EN) the tables are not determined,
    since the unflagged heads' pass 2 may have run meanwhile."""
    if f["many"]:
        # Per pair (block, kept head) in walk order with a flagged row: one
        # low-plane fetch of the head over the block's positions [0, n_b).
        blocks = many_blocks(f["nq"], tokens.size, f["q_pos0"], f["causal"],
                             query_block(model.cfg))
        flagged = [(int(heads[i]), tokens[:nb]) for q0, qbb, nb in blocks
                   for i in range(heads.size) if res.flags[i, q0:q0 + qbb].any()]
    else:
        flagged = [(int(heads[i]), tokens) for i in range(heads.size) if res.flags[i].any()]
    beat = model.cfg.beat_bytes
    statuses = {"slverr": (d.ST_AXI_SLVERR, d.FLT_DMA_RD),
                "decerr": (d.ST_AXI_DECERR, d.FLT_DMA_RD),
                "timeout": (d.ST_AXI_TIMEOUT, d.FLT_DMA_TIMEOUT)}
    for head, keys in flagged:
        for burst in refetch_bursts(model, f, keys, head):
            kind = model._error_of(*burst.span(beat), False)
            if kind is None:
                continue
            status, src = statuses[kind]
            job = model.job.job_id
            severity = model.faults.event(src, job, burst.axaddr)
            model._fault_irq(src)
            row = f["h"] * f["dim"] * out_size(f)
            for qq in range(f["nq"]):
                model._mark_spad(f["o"] + qq * f["o_stride"], row)
            size = work_bytes(f, model.cfg, tokens.size, heads.size)
            if size:
                model._mark_spad(f["work"], size)
            if f["imp"]:
                model.imp_undet = True
            model.attn_abort = severity != d.SEV_LOG
            # flt_info: the head's block in token 0 of the low plane.
            info = (f["k_lo"] + head * (f["dim"] // 2)) & ((1 << d.FLT_INFO_W) - 1)
            return (status, d.FLT_REFETCH, info, True)
    return None
