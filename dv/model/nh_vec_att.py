"""VEC sub-operations of the attention sequencer (ATT_P1, ATT_FLAG, ATT_P2,
ATT_IMP) as the attention sequencer page, section "VEC sub-operations",
defines them, with the numerics of its section "Numerics" and the vector
unit's exp, recip and max.

``att_vec(...)`` encodes one of the four descriptors; ``check_att`` holds
their descriptor rules; ``execute_att`` runs one on a scratchpad image and
the importance tables.  Every FP32 operation is one ``nh_fp`` operation, so
the results are bit exact.  The pass-1 update is the one of
``nh_attn_model`` (chunks of ``R = ARRAY_ROWS`` positions, a chunk whose
maximum stays ``-inf`` leaving the state unchanged), here continued from
the stored state of each row.

Readings taken where the page leaves a field open: w2 fields the page does
not list for an operation (signedness, PCOL, CLIP_EN, TRANSPOSE, B_FMT
without B) must be zero; ATT_FLAG takes A_FMT 0 and OUT_FMT 0 (it reads no
A); ATT_P1 without B and ATT_IMP have OUT_FMT 0 (INT8 code) and ATT_P2
OUT_FMT INT8 with OUT_SIGNED 0; the strides of operands an operation does
not read are ignored, every address must be a multiple of 8; an ATT_IMP
token at or above the tables' size is not modelled.

The MANY fields are modelled for ATT_IMP (MANY, CAUSAL with QPOS, DELTA
with INIT_FROM and the delta buffer, STREAM with VALID); ATT_P1, ATT_FLAG
and ATT_P2 with MANY are descriptor errors here. Readings: with MANY, ROWS
goes to ``max(MAX_HEADS, ARRAY_ROWS)`` and ROW_MASK is the whole of ``w13``
(row ``r`` takes part when bit ``r`` is set; vector unit page, "Attention
VEC operations"); STREAM involves no row, so it ignores ROW_MASK, and
keeps A_FMT INT32 (the format of ATT_IMP) although A holds FP32 words.
"""

from dataclasses import dataclass

import numpy as np

from . import nh_attn_model as am
from . import nh_desc as d
from . import nh_fp as fp
from . import nh_vec
from .nh_checks import NotModelled

ATT_OPS = (d.VOP_ATT_P1, d.VOP_ATT_FLAG, d.VOP_ATT_P2, d.VOP_ATT_IMP)
ATT_NAMES = {"att_p1": d.VOP_ATT_P1, "att_flag": d.VOP_ATT_FLAG, "att_p2": d.VOP_ATT_P2,
             "att_imp": d.VOP_ATT_IMP}
MASK_ROWS = 16  # rows with a ROW_MASK bit; higher rows always take part
REGIONS_USED = {
    d.VOP_ATT_P1: 1 << nh_vec.R_EXP2,
    d.VOP_ATT_FLAG: 0,
    d.VOP_ATT_P2: (1 << nh_vec.R_EXP2) | (1 << nh_vec.R_RECIP),
    d.VOP_ATT_IMP: (1 << nh_vec.R_EXP2) | (1 << nh_vec.R_RECIP),
}
QPOS_BITS = 17
# w2 bits an ATT operation may set besides OP, the formats and B_MODE.
_W2_OTHER = 0xFFFFFFFF & ~(0xFF | (0x3F << 8) | (0x3 << 17))


def att_vec(job, op, rows, cols, a=0, a_stride=0, p=0, scale=1.0, row_mask=0xFFFF, b=None,
            b_stride=0, c=0, c_stride=0, init=False, klist=False, many=False, causal=False,
            qpos=0, delta=None, init_from=0, stream=False, valid=0, **hdr):
    """An ATT_* VEC descriptor: ``op`` a name ('att_p1', ...) or code;
    ``b`` (ATT_P1: the low-plane scores, sets B_MODE 1 and OUT_FMT INT32;
    ATT_IMP with ``klist``: the keep list); ``init`` ATT_INIT. MANY fields:
    ``many``, ``causal`` with ``qpos``, ``delta`` (the delta buffer's
    address: sets DELTA) with ``init_from``, ``stream`` with ``valid``;
    ``row_mask`` is the whole of ``w13`` (bits 31:16 only with MANY)."""
    code = ATT_NAMES[op.lower()] if isinstance(op, str) else int(op)
    a_fmt = "int8" if code == d.VOP_ATT_FLAG else "int32"
    with_b = code == d.VOP_ATT_P1 and b is not None
    out_fmt = "int32" if with_b else "int8"
    desc = nh_vec.vec(job, code, rows, cols, a, a_stride, c, c_stride, a_fmt=a_fmt,
                      out_fmt=out_fmt, b=b or 0, b_stride=b_stride,
                      b_fmt="int32" if with_b else "int8",
                      b_mode="tensor" if with_b else None, p=p, scale=scale, **hdr)
    w = d.words_of(desc)
    d.set_field(w, d.VEC_CTRL_WORD, d.VEC_ATT_INIT, int(bool(init)))
    d.set_field(w, d.VEC_CTRL_WORD, d.VEC_ATT_KLIST, int(bool(klist)))
    w[d.VEC_BIAS_WORD] = 0
    w[d.VEC_ROW_MASK_WORD] = row_mask & 0xFFFFFFFF
    mw = d.VEC_MANY_WORD
    d.set_field(w, mw, d.VEC_MANY, int(bool(many)))
    d.set_field(w, mw, d.VEC_CAUSAL, int(bool(causal)))
    d.set_field(w, mw, d.VEC_DELTA, int(delta is not None))
    d.set_field(w, mw, d.VEC_STREAM, int(bool(stream)))
    d.set_field(w, mw, d.VEC_MANY_COUNT, init_from if delta is not None else valid, "count")
    d.set_field(w, d.VEC_QPOS_WORD, d.VEC_QPOS, qpos, "qpos")
    w[d.VEC_DELTA_WORD] = 0 if delta is None else delta
    return d.raw(w)


@dataclass
class AttFields:
    op: int
    rows: int
    cols: int
    a: int
    a_stride: int
    b: int
    b_stride: int
    c: int
    c_stride: int
    p: int
    scale: int
    row_mask: int
    init: bool
    klist: bool
    with_b: bool
    many: bool = False
    causal: bool = False
    qpos: int = 0
    delta: bool = False
    stream: bool = False
    count: int = 0  # INIT_FROM (DELTA) or VALID (STREAM)
    delta_addr: int = 0


def decode_att(words):
    f = nh_vec.decode_vec(words)
    mw = d.VEC_MANY_WORD
    many = bool(d.get_field(words, mw, d.VEC_MANY))
    mask = words[d.VEC_ROW_MASK_WORD] if many else d.get_field(words, d.VEC_ROW_MASK_WORD,
                                                                d.VEC_ROW_MASK)
    return AttFields(op=f["op"], rows=f["rows"], cols=f["cols"], a=f["a"],
                     a_stride=f["a_stride"], b=f["b"], b_stride=f["b_stride"], c=f["c"],
                     c_stride=f["c_stride"], p=f["p"], scale=f["scale"], row_mask=mask,
                     init=bool(d.get_field(words, d.VEC_CTRL_WORD, d.VEC_ATT_INIT)),
                     klist=bool(d.get_field(words, d.VEC_CTRL_WORD, d.VEC_ATT_KLIST)),
                     with_b=f["b_mode"] == d.VB_TENSOR, many=many,
                     causal=bool(d.get_field(words, mw, d.VEC_CAUSAL)),
                     qpos=d.get_field(words, d.VEC_QPOS_WORD, d.VEC_QPOS),
                     delta=bool(d.get_field(words, mw, d.VEC_DELTA)),
                     stream=bool(d.get_field(words, mw, d.VEC_STREAM)),
                     count=d.get_field(words, mw, d.VEC_MANY_COUNT),
                     delta_addr=words[d.VEC_DELTA_WORD])


def many_ok(words, f):
    """The MANY rules of ATT_IMP (``f`` decoded by ``decode_att``): CAUSAL
    with QPOS in ``w12`` bits 16:0 (``w12`` zero without CAUSAL), DELTA and
    STREAM not both, INIT_FROM or VALID only with them, ``w15`` only with
    DELTA (a multiple of 8), DELTA without ATT_KLIST, STREAM with ROWS 1,
    CAUSAL clear and SCALE and P zero, ``w14`` bits 15:4 zero."""
    mw = d.VEC_MANY_WORD
    if d.get_field(words, mw, d.VEC_MANY_RSVD):
        return False
    if f.causal:
        if words[d.VEC_QPOS_WORD] >> QPOS_BITS:
            return False
    elif words[d.VEC_QPOS_WORD]:
        return False
    if f.delta and f.stream:
        return False
    if f.count and not (f.delta or f.stream):
        return False
    if f.delta:
        if f.delta_addr % 8 or f.klist:
            return False
    elif words[d.VEC_DELTA_WORD]:
        return False
    if f.stream and (f.rows != 1 or f.causal or f.scale or f.p):
        return False
    return True


def check_att(words, max_heads, many_rows=None):
    """True when an ATT_* VEC descriptor is legal (attention sequencer page,
    "VEC sub-operations", and the readings of this module's header);
    ``many_rows`` bounds ROWS with MANY (``max(MAX_HEADS, ARRAY_ROWS)``;
    MAX_HEADS when not given)."""
    f = nh_vec.decode_vec(words)
    op = f["op"]
    many = bool(d.get_field(words, d.VEC_MANY_WORD, d.VEC_MANY))
    ctrl = words[d.VEC_CTRL_WORD]
    allowed = 0
    if op == d.VOP_ATT_P1:
        allowed |= 1 << d.VEC_ATT_INIT
    if op == d.VOP_ATT_IMP:
        allowed |= 1 << d.VEC_ATT_KLIST
    if ctrl & _W2_OTHER & ~allowed:
        return False
    if op == d.VOP_ATT_IMP and many:
        if not many_ok(words, decode_att(words)):
            return False
        max_heads = max(max_heads, many_rows or max_heads)
    elif words[d.VEC_ROW_MASK_WORD] >> 16 or words[12] or words[14] or words[15]:
        return False
    if not 1 <= f["rows"] <= max_heads or f["cols"] == 0:
        return False
    klist = bool(d.get_field(words, d.VEC_CTRL_WORD, d.VEC_ATT_KLIST))
    if op == d.VOP_ATT_FLAG:
        if f["cols"] != 1 or f["a_fmt"] or f["b_fmt"] or f["out_fmt"] or f["b_mode"]:
            return False
    else:
        if f["a_fmt"] != d.VF_INT32:
            return False
        if op == d.VOP_ATT_P1 and f["b_mode"] == d.VB_TENSOR:
            if f["b_fmt"] != d.VF_INT32 or f["out_fmt"] != d.VF_INT32:
                return False
            if f["b_stride"] % 8 or f["c_stride"] % 8:
                return False
        elif f["b_mode"] or f["b_fmt"]:
            return False
        elif op == d.VOP_ATT_P2:
            if f["out_fmt"] != d.VF_INT8 or f["c_stride"] % 8:
                return False
        elif f["out_fmt"]:
            return False
        if f["a_stride"] % 8:
            return False
    if op == d.VOP_ATT_IMP and klist and f["b"] % 8:
        return False
    if any(f[name] % 8 for name in ("a", "b", "c", "p")):
        return False
    return True


@dataclass
class AttResult:
    status: int
    src: int = None
    info: int = 0
    info_specified: bool = True
    flags: int = None  # ATT_FLAG: the att_flag bits
    tok_updates: list = None  # ATT_IMP: (token, delta) in position order
    tables_undetermined: bool = False  # ATT_IMP of bytes the model does not determine


def rows_taking_part(f):
    """Row indices that take part (ROW_MASK bit set, or row 16 and above;
    with MANY the 32-bit ROW_MASK alone)."""
    if f.many:
        return [r for r in range(f.rows) if f.row_mask >> r & 1]
    return [r for r in range(f.rows) if r >= MASK_ROWS or f.row_mask >> r & 1]


def _words32(spad, addr):
    idx = (np.asarray(addr, dtype=np.int64)[..., None] + np.arange(4)) % spad.size
    raw = spad[idx].astype(np.uint32)
    return (raw[..., 0] | (raw[..., 1] << 8) | (raw[..., 2] << 16) | (raw[..., 3] << 24))


def _put32(spad, undet, addr, values, bad):
    idx = ((np.asarray(addr, dtype=np.int64)[..., None] + np.arange(4)) % spad.size).reshape(-1)
    spad[idx] = np.asarray(values, dtype="<u4").view(np.uint8).reshape(-1)
    undet[idx] = bad


def _signed(x):
    x = np.asarray(x, dtype=np.int64)
    return np.where(x >= (1 << 31), x - (1 << 32), x)


def pass1_from(table, s, r, m0, l0):
    """Pass 1 of rows ``s`` (FP32 bits [rows, n]) over chunks of ``r``
    positions, continued from the state (m0, l0)."""
    rows, n = s.shape
    m = np.asarray(m0, dtype=np.uint32).copy()
    l_sum = np.asarray(l0, dtype=np.uint32).copy()
    for c0 in range(0, n, r):
        blk = s[:, c0:c0 + r]
        m_new = am.fmax(m, nh_vec.row_max(blk))
        live = m_new != am.NEG_INF
        e = np.zeros((rows, r), dtype=np.uint32)
        e[:, :blk.shape[1]] = nh_vec.f_exp(table, am.fsub(blk, m_new[:, None]))
        cs = am.tree_sum(e)
        rescale = nh_vec.f_exp(table, am.fsub(m, m_new))
        l_new = fp.fp32_add(fp.fp32_mul(l_sum, rescale), cs)
        l_sum = np.where(live, l_new, l_sum).astype(np.uint32)
        m = np.where(live, m_new, m).astype(np.uint32)
    return m, l_sum


def scores(si, scale):
    """``s = fl(fp32(si) * SCALE)`` of INT32 scores."""
    si = np.asarray(si, dtype=np.int64)
    return fp.fp32_mul(fp.int_to_fp32(si), np.full(si.shape, scale, dtype=np.uint32))


def probabilities(table, s, m, l_sum, masked=None):
    """(P, pq) of pass 2: a row with ``m = -inf`` and a ``masked`` position
    (CAUSAL) give +0."""
    if masked is None:
        masked = np.zeros(s.shape, dtype=bool)
    return am.pass2(table, s, m, l_sum, masked)


def causal_masked(f, rows):
    """[rows, COLS]: position ``t`` of row ``r`` masked when ``t > QPOS +
    r`` (CAUSAL, MANY only)."""
    ridx = np.asarray(rows, dtype=np.int64)
    if not f.causal:
        return np.zeros((ridx.size, f.cols), dtype=bool)
    return np.arange(f.cols, dtype=np.int64)[None, :] > (f.qpos + ridx)[:, None]


def execute_att(spad, undet, table, imp, words, cfg):
    """Run one ATT_* VEC on the scratchpad image (with its not-determined
    mask), the function table and the importance tables ``imp``; returns an
    ``AttResult``.  ``cfg``: the model configuration (ARRAY_ROWS is ``R``,
    MAX_HEADS bounds ROWS)."""
    if (not check_att(words, cfg.max_heads, max(cfg.max_heads, cfg.array_rows))
            or nh_vec.kl_reader_bits(words)):
        return AttResult(d.ST_DESC_ERR, d.FLT_DESC, d.OP_VEC, info_specified=False)
    f = decode_att(words)
    need = 0 if f.stream else REGIONS_USED[f.op]
    if any(need >> g & 1 and table.unknown[g] for g in range(d.FTAB_REGIONS)):
        raise NotModelled("VEC on a function-table region whose state an abort left unknown")
    missing = sum(1 << g for g in range(d.FTAB_REGIONS) if need >> g & 1 and not table.loaded[g])
    if missing:
        return AttResult(d.ST_FTAB, d.FLT_FTAB, missing | (f.op << 8), info_specified=False)
    rows = rows_taking_part(f)
    ridx = np.asarray(rows, dtype=np.int64)
    t_idx = np.arange(f.cols, dtype=np.int64)
    state = f.p + 8 * ridx
    bad_tab = any(need >> g & 1 and table.indet[g] for g in range(d.FTAB_REGIONS))

    def undet_of(addr, size=4):
        a = np.asarray(addr, dtype=np.int64)
        if a.size == 0:
            return False
        return bool(undet[(a[..., None] + np.arange(size)) % spad.size].any())

    m0 = _words32(spad, state)
    l0 = _words32(spad, state + 4)
    st_bad = undet_of(np.concatenate([state, state + 4])) if rows else False
    if f.stream:
        return _stream(spad, undet, imp, f, bad_tab)
    if f.op == d.VOP_ATT_FLAG:
        thr = np.full(len(rows), f.scale, dtype=np.uint32)
        hit = am.fp32_gt(l0, thr) if rows else np.zeros(0, dtype=bool)
        if st_bad:
            raise NotModelled("ATT_FLAG on a state the model does not determine")
        flags = sum(1 << int(r) for r, h in zip(rows, hit) if h)
        return AttResult(d.ST_OK, flags=flags)
    a_addr = f.a + ridx[:, None] * f.a_stride + 4 * t_idx[None, :]
    a_val = _signed(_words32(spad, a_addr)) if rows else np.zeros((0, f.cols), np.int64)
    bad = bad_tab or undet_of(a_addr)
    if f.op == d.VOP_ATT_P1:
        si = a_val
        if f.with_b:
            b_addr = f.b + ridx[:, None] * f.b_stride + 4 * t_idx[None, :]
            si = a_val + _signed(_words32(spad, b_addr))
            si = ((si + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)  # wrapping
            bad = bad or undet_of(b_addr)
        if not f.init:
            bad = bad or st_bad
            m_in, l_in = m0, l0
        else:
            m_in = np.full(len(rows), am.NEG_INF, dtype=np.uint32)
            l_in = np.zeros(len(rows), dtype=np.uint32)
        if rows:
            m, l_sum = pass1_from(table, scores(si, f.scale), cfg.array_rows, m_in, l_in)
            if f.with_b:
                c_addr = f.c + ridx[:, None] * f.c_stride + 4 * t_idx[None, :]
                _put32(spad, undet, c_addr, si & 0xFFFFFFFF, bad)
            _put32(spad, undet, state, m, bad)
            _put32(spad, undet, state + 4, l_sum, bad)
        return AttResult(d.ST_OK)
    bad = bad or st_bad
    if rows:
        p, pq = probabilities(table, scores(a_val, f.scale), m0, l0, causal_masked(f, rows))
    else:
        p = np.zeros((0, f.cols), dtype=np.uint32)
        pq = np.zeros((0, f.cols), dtype=np.uint8)
    if f.op == d.VOP_ATT_P2:
        c_addr = (f.c + ridx[:, None] * f.c_stride + t_idx[None, :]) % spad.size
        spad[c_addr.reshape(-1)] = pq.reshape(-1)
        undet[c_addr.reshape(-1)] = bad
        return AttResult(d.ST_OK)
    # ATT_IMP: per position, the sum over the rows in ascending order from +0
    # (DELTA: from the delta buffer's word below INIT_FROM).
    delta = np.zeros(f.cols, dtype=np.uint32)
    if f.delta:
        start = np.arange(min(f.count, f.cols), dtype=np.int64)
        delta[:start.size] = _words32(spad, f.delta_addr + 4 * start)
        bad = bad or undet_of(f.delta_addr + 4 * start)
    for i in range(len(rows)):
        delta = fp.fp32_add(delta, p[i])
    if f.delta:
        # Whole words: the odd position of an odd COLS is written +0.
        out = np.zeros(2 * -(-f.cols // 2), dtype=np.uint32)
        out[:f.cols] = delta
        _put32(spad, undet, f.delta_addr + 4 * np.arange(out.size, dtype=np.int64), out, bad)
        return AttResult(d.ST_OK)
    return _token_updates(spad, undet, imp, f, delta, bad)


def _stream(spad, undet, imp, f, bad):
    """ATT_IMP with STREAM: position ``t`` carries the FP32 word at ``A +
    4t`` below VALID and ``+0`` (not read) from VALID on, as token updates."""
    values = np.zeros(f.cols, dtype=np.uint32)
    idx = np.arange(min(f.count, f.cols), dtype=np.int64)
    addr = f.a + 4 * idx
    values[:idx.size] = _words32(spad, addr)
    if idx.size:
        bad = bad or bool(undet[(addr[:, None] + np.arange(4)) % spad.size].any())
    return _token_updates(spad, undet, imp, f, values, bad)


def _token_updates(spad, undet, imp, f, delta, bad):
    """The token updates of ATT_IMP (and STREAM): position ``t`` updates
    token ``t``, or with ATT_KLIST token ``B[t]``, ``s_t = fl(s_t +
    delta(t))`` in position order."""
    t_idx = np.arange(f.cols, dtype=np.int64)
    if f.klist:
        k_addr = f.b + 2 * t_idx
        if undet[(k_addr[:, None] + np.arange(2)) % spad.size].any():
            raise NotModelled("an ATT_IMP keep list the model does not determine")
        raw = spad[(k_addr[:, None] + np.arange(2)) % spad.size].astype(np.int64)
        tokens = raw[:, 0] | (raw[:, 1] << 8)
    else:
        tokens = t_idx
    if tokens.size and int(tokens.max()) >= imp.max_tokens:
        raise NotModelled("an ATT_IMP token at or above the token table's size")
    for tok, val in zip(tokens, delta):
        imp.tok[tok] = fp.fp32_add(imp.tok[tok:tok + 1], np.array([val], np.uint32))[0]
    return AttResult(d.ST_OK, tok_updates=list(zip(tokens.tolist(), delta.tolist())),
                     tables_undetermined=bool(bad))


def att_footprint(words, max_heads, many_rows=None):
    """(address, length) ranges a legal ATT_* VEC may write, and whether it
    updates the importance tables."""
    if not check_att(words, max_heads, many_rows):
        return [], False
    f = decode_att(words)
    if f.delta:
        return [(f.delta_addr, 8 * -(-f.cols // 2))], False
    out = [(f.p + 8 * r, 8) for r in range(f.rows)] if f.op == d.VOP_ATT_P1 else []
    if f.op == d.VOP_ATT_P1 and f.with_b:
        out += [(f.c + r * f.c_stride, 4 * f.cols) for r in range(f.rows)]
    if f.op == d.VOP_ATT_P2:
        out += [(f.c + r * f.c_stride, f.cols) for r in range(f.rows)]
    return out, f.op == d.VOP_ATT_IMP
