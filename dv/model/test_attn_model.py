"""Self-tests of the ATTN reference model (``nh_attn_model``) against the
attention sequencer page, section "Numerics": an independent float64
attention within the bound derived on that page, a scalar evaluation of the
chunked pass 1 and pass 2 in plain float32, the nibble-plane flag rule and
recompute, keep lists and head masks against the dense computation on the
kept set, the importance deltas in their order and against float64, the
table updates and layer count, the causal mask, and the descriptor errors
through the model's command execution.

Run: python3 -m pytest -q dv/model/test_attn_model.py
"""

import dataclasses
import math
import struct
import sys
from pathlib import Path

import ml_dtypes
import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from model import nh_attn_model as am  # noqa: E402
from model import nh_desc as d  # noqa: E402
from model import nh_model  # noqa: E402
from model import nh_vec  # noqa: E402

U = 2.0**-24
E_EXP = 2.2e-5  # exp where the result is normal (Vector numerics)
E_RECIP = 6.1e-5  # recip where the result is normal
TINY = 2.0**-120  # absolute slack for results flushed to zero
POS_INF = 0x7F800000


def image_words():
    return [int(line, 16) for line in (ROOT / "sw" / "ftab" / "nh_ftab_image.hex").read_text(
        encoding="ascii").splitlines() if line and not line.startswith("#")]


def loaded_table():
    table = nh_vec.FunctionTable()
    table.words[:] = np.array(image_words(), dtype=np.uint64)
    table.loaded = [True] * d.FTAB_REGIONS
    return table


TABLE = loaded_table()


def bits(x):
    return struct.unpack("<I", struct.pack("<f", x))[0]


def f32(b):
    return np.asarray(b, dtype=np.uint32).view(np.float32)


def params(scale, l_thr=POS_INF, out_scale=1.0 / 255, q_zp=0, k_zp=0, v_zp=0, out_zp=0):
    return am.AttnParams(bits(scale), l_thr if isinstance(l_thr, int) else bits(l_thr),
                         bits(out_scale), q_zp, k_zp, v_zp, out_zp)


def operands(seed, nq, h, dim, t):
    rng = np.random.default_rng(seed)
    qv = rng.integers(-128, 128, (nq, h, dim), dtype=np.int64)
    k = rng.integers(-128, 128, (t, h, dim), dtype=np.int64)
    v = rng.integers(-128, 128, (t, h, dim), dtype=np.int64)
    return qv, k, v


def default_scale(dim):
    # Scores of about +-3 standard deviations over a few units.
    return float(np.float32(1.0 / (math.sqrt(dim) * 2000.0)))


# ---------------------------------------------------------------- float64 reference


def ref_attention(qv, k, v, tokens, heads, p, masked):
    """float64 softmax(scale * QK^T) V over the kept tokens and heads:
    (S [H', NQ, n], p [H', NQ, n], o [H', NQ, D]); masked keys excluded, a
    row without an unmasked key has p = 0."""
    tokens = np.asarray(tokens)
    heads = np.asarray(heads)
    scale = float(f32(p.scale))
    qd = (qv[:, heads, :] - p.q_zp).astype(np.float64)
    kk = (k[tokens][:, heads, :] - p.k_zp).astype(np.float64)
    vv = (v[tokens][:, heads, :] - p.v_zp).astype(np.float64)
    s = np.einsum("thd,qhd->hqt", kk, qd) * scale
    mask = np.broadcast_to(masked[None], s.shape)
    s_m = np.where(mask, -np.inf, s)
    with np.errstate(invalid="ignore"):
        mx = s_m.max(axis=2, keepdims=True) if s.shape[2] else np.zeros(s.shape[:2] + (1,))
        e = np.where(mask, 0.0, np.exp(s_m - np.where(np.isfinite(mx), mx, 0.0)))
    tot = e.sum(axis=2, keepdims=True)
    prob = np.where(tot > 0, e / np.where(tot > 0, tot, 1.0), 0.0)
    o = np.einsum("hqt,thd->hqd", prob, vv) * 255.0 * float(f32(p.out_scale))
    return np.where(mask, 0.0, s), prob, o


def p_bound(s_ref, masked, r):
    """Relative bound eps_P of P per row (attention sequencer page,
    "Numerics", error bound): eta = E_EXP + 4 u Smax per exp,
    eps_l = n_c eta + (log2 R + 2 n_c) u, eps_P = eta + eps_l + E_RECIP + 2u,
    widened by 1% for the second-order terms."""
    n = s_ref.shape[2]
    n_c = max(1, -(-n // r))
    live = ~np.broadcast_to(masked[None], s_ref.shape)
    smax = np.where(live, np.abs(s_ref), 0.0).max(axis=2) if n else np.zeros(s_ref.shape[:2])
    eta = E_EXP + 4.0 * U * smax * 1.01
    eps_l = n_c * eta + (math.log2(r) + 2 * n_c) * U
    return (eta + eps_l + E_RECIP + 2 * U) * 1.01


def check_against_float64(res, qv, k, v, tokens, heads, p, r, masked):
    """Checks P, pq and o of ``res`` against float64 within the bound."""
    s_ref, p_ref, o_ref = ref_attention(qv, k, v, tokens, heads, p, masked)
    eps = p_bound(s_ref, masked, r)[..., None]
    pm = f32(res.p).astype(np.float64)
    assert np.all(np.abs(pm - p_ref) <= p_ref * eps + TINY)
    p_err = 1.0 / 510 + p_ref * (eps + U) + TINY
    assert np.all(np.abs(res.pq / 255.0 - p_ref) <= p_err)
    vv = np.abs(v[np.asarray(tokens)][:, np.asarray(heads), :] - p.v_zp).astype(np.float64)
    o_err = (abs(float(f32(p.out_scale))) * 255.0 * np.einsum("hqt,thd->hqd", p_err, vv)
             + 2 * U * np.abs(o_ref) + TINY)
    om = f32(res.o).astype(np.float64)
    assert np.all(np.abs(om - o_ref) <= o_err)
    return s_ref, p_ref, o_ref, p_err, o_err


# ---------------------------------------------------------------- scalar reference


def scalar_row(s_row, r, table):
    """Pass 1 and pass 2 of one row in plain float32 scalars, with the vector
    unit's exp and recip (an independent writing of the page's recurrence):
    returns (m, l, P) as float32 values."""

    def ex(x):
        return f32(nh_vec.f_exp(table, np.array([np.float32(x).view(np.uint32)])))[0]

    def rc(x):
        return f32(nh_vec.f_recip(table, np.array([np.float32(x).view(np.uint32)])))[0]

    s_row = [np.float32(x) for x in s_row]
    m = np.float32(-np.inf)
    lsum = np.float32(0.0)
    for c0 in range(0, len(s_row), r):
        chunk = s_row[c0:c0 + r]
        m_new = max([m] + chunk)
        if m_new == -np.inf:
            continue
        level = [ex(np.float32(x - m_new)) for x in chunk] + [np.float32(0.0)] * (r - len(chunk))
        while len(level) > 1:
            level = [np.float32(level[i] + level[i + 1]) for i in range(0, len(level), 2)]
        lsum = np.float32(np.float32(lsum * ex(np.float32(m - m_new))) + level[0])
        m = m_new
    if m == -np.inf:
        return m, lsum, [np.float32(0.0)] * len(s_row)
    rl = rc(lsum)
    return m, lsum, [np.float32(0.0) if x == -np.inf else np.float32(ex(np.float32(x - m)) * rl)
                     for x in s_row]


@pytest.mark.parametrize("t, r, seed", [(13, 4, 1), (40, 4, 2), (70, 32, 3), (16, 16, 4)])
def test_rows_against_scalar_float32_evaluation(t, r, seed):
    qv, k, v = operands(seed, 1, 2, 16, t)
    p = params(default_scale(16) * 3)  # wide scores: chunk maxima change often
    res = am.compute(TABLE, p, qv, v, np.arange(t), np.arange(2), r, k=k)
    for hh in range(2):
        s_row = f32(res.s[hh, 0])
        m, lsum, prob = scalar_row(s_row, r, TABLE)
        assert np.float32(m).view(np.uint32) == res.m[hh, 0]
        assert np.float32(lsum).view(np.uint32) == res.l[hh, 0]
        assert np.array_equal(np.array(prob, dtype=np.float32).view(np.uint32), res.p[hh, 0])
    # Scores are fl(fp32(si) * SCALE) of the exact integer scores.
    si = np.einsum("thd,qhd->hqt", k, qv)
    assert np.array_equal(res.si, si)
    s_exp = (si.astype(np.float32) * np.float32(f32(p.scale))).astype(np.float32)
    assert np.array_equal(res.s, s_exp.view(np.uint32))


def test_chunk_order_changes_the_result():
    """The chunked recurrence is not a one-chunk evaluation: with chunk
    maxima that rise, the normalizer of chunks of 4 differs from that of one
    chunk of 64 for some seed, so the chunk size is observable."""
    diffs = 0
    for seed in range(6):
        qv, k, v = operands(seed, 1, 1, 16, 64)
        p = params(default_scale(16) * 4)
        a = am.compute(TABLE, p, qv, v, np.arange(64), [0], 4, k=k)
        b = am.compute(TABLE, p, qv, v, np.arange(64), [0], 64, k=k)
        diffs += int(a.l[0, 0] != b.l[0, 0])
    assert diffs > 0


# ---------------------------------------------------------------- against float64


@pytest.mark.parametrize("nq, h, dim, t, r, many, seed", [
    (1, 4, 16, 37, 4, False, 11),
    (1, 2, 64, 100, 32, False, 12),
    (1, 3, 32, 8, 4, False, 13),
    (5, 4, 16, 29, 4, True, 14),
    (3, 2, 128, 40, 16, True, 15),
    (1, 2, 64, 300, 32, False, 16),
])
def test_against_float64(nq, h, dim, t, r, many, seed):
    qv, k, v = operands(seed, nq, h, dim, t)
    p = params(default_scale(dim), q_zp=3, k_zp=-5, v_zp=7, out_zp=-2)
    res = am.compute(TABLE, p, qv, v, np.arange(t), np.arange(h), r, k=k)
    masked = np.zeros((nq, t), dtype=bool)
    s_ref, p_ref, o_ref, _, o_err = check_against_float64(res, qv, k, v, np.arange(t),
                                                          np.arange(h), p, r, masked)
    # Stored outputs: BF16 rounds to nearest even, INT8 rounds ties to even,
    # adds OUT_ZP and saturates (independent conversions of the FP32 o).
    o = f32(res.o)
    bf = am.store_bytes(res.o, d.OUT_BF16, True, 0).view("<u2")
    assert np.array_equal(bf, o.astype(ml_dtypes.bfloat16).view(np.uint16))
    i8 = am.store_bytes(res.o, d.OUT_INT8, True, p.out_zp).view(np.int8)
    assert np.array_equal(i8, np.clip(np.rint(o.astype(np.float64)) + p.out_zp, -128, 127))
    u8 = am.store_bytes(res.o, d.OUT_INT8, False, 200)
    assert np.array_equal(u8, np.clip(np.rint(o.astype(np.float64)) + 200, 0, 255))
    # The bound on P is tight enough to mean something: the probabilities of
    # a command that left out the last chunk (the last token of a row of
    # one chunk) fail it.
    n_short = t - r if t > r else t - 1
    short = am.compute(TABLE, p, qv, v, np.arange(n_short), np.arange(h), r, k=k)
    eps = p_bound(s_ref, masked, r)[..., None]
    assert np.any(np.abs(f32(short.p).astype(np.float64) - p_ref[..., :n_short])
                  > p_ref[..., :n_short] * eps + TINY)


# ---------------------------------------------------------------- causal mask


def test_causal_mask_and_fully_masked_row():
    nq, h, dim, t, r = 5, 2, 16, 24, 4
    qv, k, v = operands(21, nq, h, dim, t)
    p = params(default_scale(dim), out_zp=5)
    tokens = np.array([3, 4, 6, 9, 10, 11, 15, 20, 23])
    q_pos0 = 2  # query 0 sees t <= 2: no kept key; query 1 only token 3
    res = am.compute(TABLE, p, qv, v, tokens, np.arange(h), r, k=k, causal=True, q_pos0=q_pos0)
    masked = tokens[None, :] > (q_pos0 + np.arange(nq))[:, None]
    check_against_float64(res, qv, k, v, tokens, np.arange(h), p, r, masked)
    mask3 = np.broadcast_to(masked[None], res.p.shape)
    assert np.all(res.p[mask3] == 0) and np.all(res.pq[mask3] == 0)
    assert np.all(res.s[mask3] == am.NEG_INF)
    # Fully masked row: m = -inf, l = +0, P = 0, o = +0, stored as OUT_ZP.
    assert np.all(res.m[:, 0] == am.NEG_INF) and np.all(res.l[:, 0] == 0)
    assert np.all(res.o[:, 0] == 0)
    assert np.all(am.store_bytes(res.o, d.OUT_INT8, True, 5)[:, 0] == 5)
    # One unmasked key: its probability is exp(0) * recip(exp(0)) = 1.
    assert np.all(np.abs(f32(res.p[:, 1, 0]) - 1.0) < 1e-4)
    assert np.all(res.pq[:, 1, 0] == 255)
    # Without CAUSAL the same rows see every kept key.
    dense = am.compute(TABLE, p, qv, v, tokens, np.arange(h), r, k=k)
    assert np.all(dense.p[:, 0] != 0)


# ---------------------------------------------------------------- progressive precision


def planes(k):
    lo = np.mod(k, 16)
    return (k - lo) // 16, lo


@pytest.mark.parametrize("mode", ["none", "some", "all"])
def test_progressive_precision_flags(mode):
    nq, h, dim, t, r = 4, 4, 16, 30, 4
    qv, k, v = operands(31, nq, h, dim, t)
    k_hi, k_lo = planes(k)
    assert np.array_equal(16 * k_hi + k_lo, k)
    scale = default_scale(dim) * 2
    # float64 normalizers of the high-plane rows, for choosing L_THR
    s_hi = np.einsum("thd,qhd->hqt", 16.0 * k_hi, qv.astype(np.float64)) * float(np.float32(scale))
    l_ref = np.exp(s_hi - s_hi.max(axis=2, keepdims=True)).sum(axis=2)
    if mode == "none":
        l_thr = POS_INF
        want = np.zeros(l_ref.shape, dtype=bool)
    elif mode == "all":
        l_thr = 0.0
        want = np.ones(l_ref.shape, dtype=bool)
    else:
        vals = np.sort(l_ref.reshape(-1))
        gaps = vals[1:] / vals[:-1]
        mid = len(vals) // 2
        i = mid + int(np.argmax(gaps[mid - 4:mid + 4] > 1.01)) - 4
        assert gaps[i] > 1.01
        l_thr = float(np.sqrt(vals[i] * vals[i + 1]))
        want = l_ref > l_thr
        assert want.any() and not want.all()
    p = params(scale, l_thr=l_thr)
    res = am.compute(TABLE, p, qv, v, np.arange(t), np.arange(h), r, k_hi=k_hi, k_lo=k_lo)
    assert np.array_equal(res.flags, want)
    # Flagged rows equal the INT8-key result, unflagged rows the result of
    # the keys 16 * k_hi, row by row and bit for bit.
    full = am.compute(TABLE, p, qv, v, np.arange(t), np.arange(h), r, k=k)
    high = am.compute(TABLE, p, qv, v, np.arange(t), np.arange(h), r, k=16 * k_hi)
    assert np.array_equal(res.l_hi, high.l) and np.array_equal(res.m_hi, high.m)
    for name in ("si", "s", "m", "l", "p", "pq", "oi", "o"):
        got = getattr(res, name)
        exp_full = getattr(full, name)
        exp_high = getattr(high, name)
        sel = want.reshape(want.shape + (1,) * (got.ndim - 2))
        assert np.array_equal(got, np.where(sel, exp_full, exp_high)), name
    if mode == "all":
        assert np.array_equal(res.tok_delta, full.tok_delta)
        assert np.array_equal(res.head_delta, full.head_delta)
    if mode == "none":
        assert np.array_equal(res.tok_delta, high.tok_delta)
    # The flag rule itself: l > L_THR on the high-plane pass-1 normalizer.
    assert np.array_equal(res.flags, f32(res.l_hi) > np.float32(f32(p.l_thr)))


# ---------------------------------------------------------------- keep lists, head masks


@pytest.mark.parametrize("many, nq, seed", [(False, 1, 41), (True, 3, 42)])
def test_keep_list_and_head_mask_equal_dense_on_kept_set(many, nq, seed):
    h, dim, t, r = 4, 16, 50, 4
    qv, k, v = operands(seed, nq, h, dim, t)
    rng = np.random.default_rng(seed)
    tokens = np.sort(rng.choice(t, 19, replace=False))
    heads = np.array([0, 2, 3])
    p = params(default_scale(dim), q_zp=-1, k_zp=2, v_zp=-3)
    res = am.compute(TABLE, p, qv, v, tokens, heads, r, k=k)
    dense = am.compute(TABLE, p, qv[:, heads, :], v[tokens][:, heads, :], np.arange(tokens.size),
                       np.arange(heads.size), r, k=k[tokens][:, heads, :])
    for name in ("si", "s", "m", "l", "p", "pq", "oi", "o", "tok_delta", "head_delta"):
        assert np.array_equal(getattr(res, name), getattr(dense, name)), name
    check_against_float64(res, qv, k, v, tokens, heads, p, r, np.zeros((nq, tokens.size), bool))


# ---------------------------------------------------------------- importance


def test_importance_deltas_in_their_order():
    nq, h, dim, t, r = 3, 3, 16, 7, 4
    qv, k, v = operands(51, nq, h, dim, t)
    p = params(default_scale(dim) * 2, out_scale=1.0 / 255 / 3)
    heads = np.array([0, 2])
    tokens = np.array([0, 1, 3, 4, 6])
    res = am.compute(TABLE, p, qv, v, tokens, heads, r, k=k)
    pm = f32(res.p)
    om = f32(res.o)
    for j in range(tokens.size):
        acc = np.float32(0.0)
        for hh in range(heads.size):  # heads ascending, then queries ascending
            for qq in range(nq):
                acc = np.float32(acc + pm[hh, qq, j])
        assert acc.view(np.uint32) == res.tok_delta[j]
    for hh in range(heads.size):
        acc = np.float32(0.0)
        for qq in range(nq):  # queries ascending, then dimensions ascending
            for dd in range(dim):
                acc = np.float32(acc + np.abs(om[hh, qq, dd]))
        assert acc.view(np.uint32) == res.head_delta[hh]


@pytest.mark.parametrize("seed", [61, 62])
def test_importance_deltas_against_float64(seed):
    nq, h, dim, t, r = 6, 4, 32, 45, 4
    qv, k, v = operands(seed, nq, h, dim, t)
    p = params(default_scale(dim))
    res = am.compute(TABLE, p, qv, v, np.arange(t), np.arange(h), r, k=k)
    masked = np.zeros((nq, t), dtype=bool)
    s_ref, p_ref, o_ref, _, o_err = check_against_float64(res, qv, k, v, np.arange(t),
                                                          np.arange(h), p, r, masked)
    eps = p_bound(s_ref, masked, r)[..., None]
    n_add = h * nq  # additions per token delta
    tok_ref = p_ref.sum(axis=(0, 1))
    tok_err = (p_ref * eps + TINY).sum(axis=(0, 1)) + n_add * U * tok_ref * 1.01
    assert np.all(np.abs(f32(res.tok_delta) - tok_ref) <= tok_err)
    head_ref = np.abs(o_ref).sum(axis=(1, 2))
    head_err = o_err.sum(axis=(1, 2)) + nq * dim * U * (head_ref + o_err.sum(axis=(1, 2)))
    assert np.all(np.abs(f32(res.head_delta) - head_ref) <= head_err)


# ---------------------------------------------------------------- command execution

RING = 0x80000
REC = 0x90000
KMEM = 0x10000
VMEM = 0x20000
KLOMEM = 0x30000
QADDR = 0x0000
OADDR = 0x0400
PADDR = 0x0800
WORK = 0x1000
KL_BASE = 0x3000
KL_SHIFT = 9
SENT = 0xA5


def new_model(engine=True, table=True):
    cfg = dataclasses.replace(nh_model.ModelConfig.smallcell(mem_size=1 << 20), attn_engine=engine,
                              attn_many=True)
    model = nh_model.NpuModel(cfg)
    if table:
        model.ftab.words[:] = np.array(image_words(), dtype=np.uint64)
        model.ftab.loaded = [True] * d.FTAB_REGIONS
    model.reg_write(d.REG_KL_BASE, KL_BASE)
    model.reg_write(d.REG_KL_SHIFT, KL_SHIFT)
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    model.faults.sev[d.FLT_FTAB] = d.SEV_LOG
    return model


def run(model, body, job=1):
    ring = d.Ring(RING, 64)
    model.setup_ring(0, RING, 64)
    first = len(model.log)
    model.doorbell(0, ring.push(model, [d.job_begin(job)] + body + [d.job_end(job, REC)]))
    model.run()
    return [e.status for e in model.log[first:] if e.op == "ATTN"]


def load(model, qv, k, v, p, nibble=False):
    model.spad_write(QADDR, qv.astype(np.int8).tobytes())
    model.spad_write(OADDR, bytes([SENT]) * 0x400)
    if nibble:
        hi, lo = planes(k)

        def pack(x):
            e = (x.reshape(x.shape[0], -1) & 15).astype(np.uint8)
            return (e[:, 0::2] | (e[:, 1::2] << 4)).tobytes()

        model.write(KMEM, pack(hi))
        model.write(KLOMEM, pack(lo))
    else:
        model.write(KMEM, k.astype(np.int8).tobytes())
    model.write(VMEM, v.astype(np.int8).tobytes())
    model.spad_write(PADDR, struct.pack("<III", p.scale, p.l_thr, p.out_scale)
                     + bytes([p.q_zp & 0xFF, p.k_zp & 0xFF, p.v_zp & 0xFF, p.out_zp & 0xFF]))


def desc(h, dim, t, job=1, **kw):
    args = dict(q=QADDR, o=OADDR, o_stride=h * dim * (2 if kw.get("out_fmt") == "bf16" else 1),
                k=KMEM, v=VMEM, work=WORK, param=PADDR)
    if kw.get("nibble"):
        args["k_lo"] = KLOMEM
    args.update(kw)
    return d.attn(job, h, dim, t, **args)


@pytest.mark.parametrize("out_fmt, nibble", [("int8", False), ("bf16", False), ("bf16", True)])
def test_command_with_keep_list_and_head_mask(out_fmt, nibble):
    h, dim, t, nq = 4, 16, 40, 3
    qv, k, v = operands(71, nq, h, dim, t)
    p = params(default_scale(dim), l_thr=1.5 if nibble else POS_INF, q_zp=1,
               k_zp=0 if nibble else 4, v_zp=-2, out_zp=3)
    model = new_model()
    load(model, qv, k, v, p, nibble)
    tokens = [1, 2, 5, 8, 13, 21, 22, 30, 39]
    model.spad_write(KL_BASE + (2 << KL_SHIFT), d.keep_slot(tokens, head_mask=0b1011))
    sts = run(model, [desc(h, dim, t, nq=nq, many=True, out_fmt=out_fmt, nibble=nibble, kl=2,
                           kl_tokens=True, kl_heads=True)])
    assert sts == [d.ST_OK]
    heads = [0, 1, 3]
    if nibble:
        hi, lo = planes(k)
        res = am.compute(TABLE, p, qv, v, tokens, heads, 4, k_hi=hi, k_lo=lo)
        assert res.flags.any() and not res.flags.all()
    else:
        res = am.compute(TABLE, p, qv, v, tokens, heads, 4, k=k)
    fmt = d.OUT_BF16 if out_fmt == "bf16" else d.OUT_INT8
    size = 2 if fmt == d.OUT_BF16 else 1
    out = am.store_bytes(res.o, fmt, True, p.out_zp)
    row = h * dim * size
    got = np.frombuffer(model.spad_read(OADDR, nq * row), np.uint8).reshape(nq, h, dim * size)
    for i, hh in enumerate(heads):
        assert np.array_equal(got[:, hh], out[i])
    assert np.all(got[:, 2] == SENT)  # the pruned head's rows are not written
    assert not model.spad_care(WORK, WORK + 64).any()  # work area: not determined


@pytest.mark.parametrize("config, nq, t, causal", [("macrocell", 1, 70, False),
                                                   ("smallcell", 4, 21, True)])
def test_command_chunks_and_causal_mask(config, nq, t, causal):
    """Chunks of ARRAY_ROWS (one query) or ARRAY_COLS (many) kept tokens of
    the configuration, and the causal mask from Q_POS0."""
    h, dim = 2, 32
    qv, k, v = operands(75, nq, h, dim, t)
    p = params(default_scale(dim), out_zp=-1)
    cfg = getattr(nh_model.ModelConfig, config)(mem_size=1 << 20)
    model = nh_model.NpuModel(dataclasses.replace(cfg, attn_engine=True, attn_many=True))
    model.ftab.words[:] = np.array(image_words(), dtype=np.uint64)
    model.ftab.loaded = [True] * d.FTAB_REGIONS
    load(model, qv, k, v, p)
    sts = run(model, [desc(h, dim, t, nq=nq, many=nq > 1, causal=causal, q_pos0=9)])
    assert sts == [d.ST_OK]
    r = cfg.array_cols if nq > 1 else cfg.array_rows
    res = am.compute(TABLE, p, qv, v, np.arange(t), np.arange(h), r, k=k, causal=causal,
                     q_pos0=9)
    out = am.store_bytes(res.o, d.OUT_INT8, True, p.out_zp)
    got = np.frombuffer(model.spad_read(OADDR, nq * h * dim), np.uint8).reshape(nq, h, dim)
    assert np.array_equal(got.transpose(1, 0, 2), out)
    masked = np.arange(t)[None, :] > (9 + np.arange(nq))[:, None] if causal else \
        np.zeros((nq, t), dtype=bool)
    check_against_float64(res, qv, k, v, np.arange(t), np.arange(h), p, r, masked)


def test_importance_tables_and_layer_count():
    h, dim, t = 4, 16, 20
    qv, k, v = operands(81, 1, h, dim, t)
    p = params(default_scale(dim))
    model = new_model()
    load(model, qv, k, v, p)
    tokens = [0, 3, 4, 9, 19]
    model.spad_write(KL_BASE, d.keep_slot(tokens, head_mask=0b0110))
    attn = desc(h, dim, t, imp=True, kl=0, kl_tokens=True, kl_heads=True)
    sts = run(model, [d.imp_clear(1, t, h), attn, attn])
    assert sts == [d.ST_OK, d.ST_OK]
    res = am.compute(TABLE, p, qv, v, tokens, [1, 2], 4, k=k)
    tok = np.zeros(model.cfg.max_tokens, dtype=np.float32)
    head = np.zeros(model.cfg.max_heads, dtype=np.float32)
    for _ in range(2):
        tok[tokens] = (tok[tokens] + f32(res.tok_delta)).astype(np.float32)
        head[[1, 2]] = (head[[1, 2]] + f32(res.head_delta)).astype(np.float32)
    assert np.array_equal(model.imp.tok, tok.view(np.uint32))
    assert np.array_equal(model.imp.head, head.view(np.uint32))
    assert model.imp.l == 2
    # Without IMP_EN nothing changes; in a new job without IMP_CLEAR, IMP_EN
    # is a descriptor error.
    before = model.imp.tok.copy()
    assert run(model, [desc(h, dim, t, job=2)], job=2) == [d.ST_OK]
    assert np.array_equal(model.imp.tok, before) and model.imp.l == 2
    attn3 = desc(h, dim, t, job=3, imp=True, kl=0, kl_tokens=True, kl_heads=True)
    assert run(model, [attn3], job=3) == [d.ST_DESC_ERR]
    assert model.imp.l == 2


def test_engine_absent_and_function_table():
    h, dim, t = 2, 16, 8
    qv, k, v = operands(91, 1, h, dim, t)
    p = params(default_scale(dim))
    model = new_model(engine=False)
    load(model, qv, k, v, p)
    assert run(model, [desc(h, dim, t)]) == [d.ST_NO_ENGINE]
    assert model.spad_read(OADDR, 4) == bytes([SENT]) * 4
    model = new_model(table=False)
    load(model, qv, k, v, p)
    assert run(model, [desc(h, dim, t)]) == [d.ST_FTAB]
    assert model.faults.counts[d.FLT_FTAB] == 1


def _raw_with(word, value):
    def make(h, dim, t):
        w = list(d.words_of(desc(h, dim, t)))
        w[word] |= value
        return d.raw(w)
    return make


ERRORS = {
    "h_zero": lambda h, dim, t: desc(0, dim, t),
    "h_above_max": lambda h, dim, t: desc(5, dim, t),
    "d_not_allowed": lambda h, dim, t: desc(h, 24, t),
    "t_zero": lambda h, dim, t: desc(h, dim, 0),
    "t_above_max": lambda h, dim, t: desc(h, dim, 257),
    "nq_zero": lambda h, dim, t: desc(h, dim, t, nq=0, many=True),
    "nq_without_many": lambda h, dim, t: desc(h, dim, t, nq=2),
    "causal_without_many": lambda h, dim, t: desc(h, dim, t, causal=True),
    "nibble_k_lo_zero": lambda h, dim, t: desc(h, dim, t, nibble=True, k_lo=0),
    "nibble_k_zp": "k_zp",
    "same_channels": lambda h, dim, t: desc(h, dim, t, k_chan=2, v_chan=2),
    "out_fmt_int32": lambda h, dim, t: desc(h, dim, t, out_fmt=1),
    "out_fmt_fp32": lambda h, dim, t: desc(h, dim, t, out_fmt=3),
    "q_outside": lambda h, dim, t: desc(h, dim, t, q=16 * 1024 - 16),
    "o_outside": lambda h, dim, t: desc(h, dim, t, o=16 * 1024 - 16),
    "param_outside": lambda h, dim, t: desc(h, dim, t, param=16 * 1024 - 8),
    "param_misaligned": lambda h, dim, t: desc(h, dim, t, param=PADDR + 4),
    "work_misaligned": lambda h, dim, t: desc(h, dim, t, work=WORK + 32),
    "q_misaligned": lambda h, dim, t: desc(h, dim, t, q=QADDR + 4),
    "o_misaligned": lambda h, dim, t: desc(h, dim, t, o=OADDR + 4),
    "o_stride_misaligned": lambda h, dim, t: desc(h, dim, t, o_stride=h * dim + 4),
    "work_outside": lambda h, dim, t: desc(h, dim, t, work=16 * 1024 - 256),
    "imp_not_cleared": lambda h, dim, t: desc(h, dim, t, imp=True),
    "kl_tokens_without_kl_en": lambda h, dim, t: desc(h, dim, t, kl_tokens=True),
    "slot_count_above_t": "slot:count",
    "slot_not_ascending": "slot:order",
    "slot_index_at_t": "slot:index",
    "reserved_flag_bit7": _raw_with(d.ATTN_FLAGS_WORD, 1 << 7),
    "reserved_flag_bit12": _raw_with(d.ATTN_FLAGS_WORD, 1 << 12),
    "reserved_word11": _raw_with(d.ATTN_ADDR_HI_WORD, 1 << 24),
    "reserved_word15": _raw_with(15, 1),
}


@pytest.mark.parametrize("name", sorted(ERRORS) + ["legal"])
def test_descriptor_errors(name):
    h, dim, t = 4, 16, 12
    qv, k, v = operands(101, 1, h, dim, t)
    p = params(default_scale(dim))
    if name == "nibble_k_zp":
        p = dataclasses.replace(p, k_zp=1)
    model = new_model()
    load(model, qv, k, v, p, nibble=name == "nibble_k_zp")
    kind = ERRORS.get(name)
    if name == "legal":
        body = desc(h, dim, t)
    elif name == "nibble_k_zp":
        body = desc(h, dim, t, nibble=True)
    elif isinstance(kind, str) and kind.startswith("slot:"):
        lists = {"count": list(range(t + 1)), "order": [1, 3, 3, 5], "index": [0, 4, t]}
        model.spad_write(KL_BASE, d.keep_slot(lists[kind[5:]]))
        body = desc(h, dim, t, kl=0, kl_tokens=True)
    else:
        body = kind(h, dim, t)
    sts = run(model, [body])
    if name == "legal":
        assert sts == [d.ST_OK]
        assert model.spad_read(OADDR, 4) != bytes([SENT]) * 4
        return
    assert sts == [d.ST_DESC_ERR]
    assert model.faults.counts[d.FLT_DESC] >= 1
    assert model.spad_read(OADDR, h * dim) == bytes([SENT]) * (h * dim)


def test_reservation_orders_owned_engines():
    """A younger DMA on K_CHAN does not pass an ATTN waiting on a semaphore,
    while a DMA on another channel may."""
    h, dim, t = 2, 16, 8
    qv, k, v = operands(111, 1, h, dim, t)
    p = params(default_scale(dim))
    model = new_model()
    load(model, qv, k, v, p)
    attn = desc(h, dim, t, wait=0)
    dma_k = d.dma(1, 0, "rd", 0x50000, 0x2800, 64, signal=0)
    sts = run(model, [attn, dma_k])
    assert sts == []  # the DMA on K_CHAN waits for the ATTN, which waits for it
    model = new_model()
    load(model, qv, k, v, p)
    dma_other = d.dma(1, 2, "rd", 0x50000, 0x2800, 64, signal=0)
    assert run(model, [attn, dma_other]) == [d.ST_OK]


def test_abort_leaves_outputs_work_area_and_tables_undetermined():
    h, dim, t = 4, 16, 12
    qv, k, v = operands(121, 1, h, dim, t)
    p = params(default_scale(dim))
    model = new_model()
    load(model, qv, k, v, p)
    model.abort_job(1)
    run(model, [d.imp_clear(1, t, h), desc(h, dim, t, imp=True)])
    assert not model.spad_care(OADDR, OADDR + h * dim).any()
    size = am.work_bytes(am.decode(d.words_of(desc(h, dim, t))), model.cfg, t, h)
    assert size > 0 and not model.spad_care(WORK, WORK + size).any()
    assert model.spad_care(QADDR, QADDR + h * dim).all()  # read only
    assert model.imp_undet


def test_nan_scale_follows_the_formulas():
    """SCALE = NaN: every score, m, l and P is the canonical NaN, pq is 0 (NaN
    converts to 0), o is +0 and the token deltas are NaN."""
    qv, k, v = operands(131, 1, 2, 16, 9)
    p = dataclasses.replace(params(1.0), scale=0x7FC00000)
    res = am.compute(TABLE, p, qv, v, np.arange(9), np.arange(2), 4, k=k)
    for x in (res.s, res.m, res.l, res.p, res.tok_delta):
        assert np.all(x == 0x7FC00000)
    assert np.all(res.pq == 0) and np.all(res.oi == 0) and np.all(res.o == 0)
    assert np.all(res.head_delta == 0)


def test_plane_helpers_match_the_page_layout():
    """Element e = h*D + d of token t in byte e/2 of the token row, the even
    element in bits 3:0; k = 16*k_hi + k_lo with k_hi signed."""
    _, k, _ = operands(141, 1, 2, 16, 5)
    hi, lo = am.pack_planes(k)
    flat = k.reshape(5, -1)
    for t in range(5):
        for e in range(flat.shape[1]):
            byte_hi, byte_lo = int(hi[t, e // 2]), int(lo[t, e // 2])
            nib_hi = (byte_hi >> (4 * (e % 2))) & 15
            nib_lo = (byte_lo >> (4 * (e % 2))) & 15
            assert 16 * (nib_hi - 16 if nib_hi >= 8 else nib_hi) + nib_lo == flat[t, e]


def test_nibble_with_causal_mask_and_keep_list():
    """Flagged rows equal the INT8-key rows and unflagged rows the 16*k_hi
    rows also with the causal mask and a keep list."""
    nq, h, dim, t, r = 4, 2, 16, 26, 4
    qv, k, v = operands(151, nq, h, dim, t)
    k_hi, k_lo = planes(k)
    tokens = np.array([0, 2, 3, 7, 8, 9, 12, 17, 19, 25])
    kw = dict(causal=True, q_pos0=6)
    p = params(default_scale(dim) * 2, l_thr=1.3)
    res = am.compute(TABLE, p, qv, v, tokens, np.arange(h), r, k_hi=k_hi, k_lo=k_lo, **kw)
    full = am.compute(TABLE, p, qv, v, tokens, np.arange(h), r, k=k, **kw)
    high = am.compute(TABLE, p, qv, v, tokens, np.arange(h), r, k=16 * k_hi, **kw)
    assert res.flags.any() and not res.flags.all()
    sel = res.flags[..., None]
    for name in ("p", "pq", "o"):
        assert np.array_equal(getattr(res, name),
                              np.where(sel, getattr(full, name), getattr(high, name))), name


@pytest.mark.parametrize("kind, status, src", [("slverr", d.ST_AXI_SLVERR, d.FLT_DMA_RD),
                                               ("decerr", d.ST_AXI_DECERR, d.FLT_DMA_RD),
                                               ("timeout", d.ST_AXI_TIMEOUT,
                                                d.FLT_DMA_TIMEOUT)])
def test_refetch_error_fails_the_command(kind, status, src):
    """A low-plane refetch that answers an error (attention sequencer page,
    "Single query (decode)"): the DMA's event with the burst's AxADDR, then
    REFETCH, the command's status the DMA's, the job aborted at the default
    severities; an error on a head that is not flagged is never fetched."""
    h, dim, t = 4, 16, 24
    qv, k, v = operands(91, 1, h, dim, t)
    p = params(default_scale(dim) * 40, l_thr=0.5)  # every row flagged
    model = new_model()
    model.faults.sev[d.FLT_DESC] = d.SEV_ABORT
    load(model, qv, k, v, p, nibble=True)
    row = h * dim // 2
    bad = KLOMEM + 7 * row + 2 * (dim // 2)  # token 7, head 2
    model.axi_error(bad, bad + dim // 2, kind, "read")
    assert run(model, [desc(h, dim, t, nibble=True)]) == [status]
    ev = model.faults.events
    assert [e.src for e in ev] == [src, d.FLT_REFETCH]
    beat = model.cfg.beat_bytes
    assert ev[0].info == bad - bad % beat and ev[0].info_specified
    # REFETCH's info: the failing head's block in token 0 of the low plane.
    assert ev[1].info == KLOMEM + 2 * (dim // 2) and ev[1].info_specified
    assert model.faults.first_src == src and model.rings[0].halted and not model.records
    # The same error with no row flagged: no refetch, the command is OK.
    model = new_model()
    load(model, qv, k, v, params(default_scale(dim)), nibble=True)
    model.axi_error(bad, bad + dim // 2, kind, "read")
    assert run(model, [desc(h, dim, t, nibble=True)]) == [d.ST_OK]
    # Flagged rows on other heads only: head 2 kept out by the head mask.
    model = new_model()
    load(model, qv, k, v, p, nibble=True)
    model.axi_error(bad, bad + dim // 2, kind, "read")
    model.spad_write(KL_BASE, d.keep_slot([], head_mask=0b1011))
    assert run(model, [desc(h, dim, t, nibble=True, kl=0, kl_heads=True)]) == [d.ST_OK]
