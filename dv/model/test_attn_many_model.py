"""Self-tests of the MANY (prefill) path of the ATTN reference model
(``nh_attn_model``) against the attention sequencer page, section "Many
queries (prefill)": an independent float64 attention per (query, head) row
within the page's bound (numeric chunks of R over the row's block
positions), the blocks and their key counts ``n_b``, query positions and the
causal rule with a keep list (list positions), the orders of the token and
head importance updates (written again here as scalar float32 loops), the
per-row refetch of NIBBLE, the MANY work area, the MANY descriptor errors
and the release's built set, and a refetch error.

Run: python3 -m pytest -q dv/model/test_attn_many_model.py
"""

import dataclasses
import math
import sys
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

from model import nh_attn_model as am  # noqa: E402
from model import nh_desc as d  # noqa: E402
from model import nh_model  # noqa: E402
from test_attn_model import (KL_BASE, KL_SHIFT, KLOMEM, OADDR, SENT, TABLE, WORK,  # noqa: E402
                             default_scale, desc, load, new_model, operands, params, run)

U = 2.0**-24
E_EXP = 2.2e-5
E_RECIP = 6.1e-5
TINY = 2.0**-120
SMALL = nh_model.ModelConfig.smallcell(mem_size=1 << 20)
MACRO = nh_model.ModelConfig.macrocell(mem_size=1 << 20)


def f32(b):
    return np.asarray(b, dtype=np.uint32).view(np.float32)


def median_threshold(p, qv, v, k, heads, cfg, **kw):
    """``p`` with L_THR between the high-plane normalizers of the rows, so
    that about half of them are flagged."""
    k_hi, _ = am.split_planes(k)
    high = am.compute_many(TABLE, p, qv, v, np.arange(k.shape[0]), heads, cfg, k=16 * k_hi, **kw)
    vals = np.unique(f32(high.l).astype(np.float64))
    mid = vals.size // 2
    thr = np.float32((vals[mid - 1] + vals[mid]) / 2).view(np.uint32)
    return dataclasses.replace(p, l_thr=int(thr))


def blocks_of(nq, n, q_pos0, causal, qb):
    """(q0, QB_b, n_b) per block, written again from the page."""
    out = []
    q0 = 0
    while q0 < nq:
        qbb = min(qb, nq - q0)
        out.append((q0, qbb, min(n, q_pos0 + q0 + qbb) if causal else n))
        q0 += qb
    return out


# ---------------------------------------------------------------- float64 reference


def ref_many(qv, k, v, tokens, heads, p, causal, q_pos0, qb):
    """float64 attention of every (query, head) row over the kept positions:
    key position t is excluded for query q when causal and t > Q_POS0 + q
    (list positions).  Returns (S, prob, o) [H', NQ, n], [H', NQ, D] and the
    row key counts n_b [NQ]."""
    tokens = np.asarray(tokens)
    heads = np.asarray(heads)
    nq, n = qv.shape[0], tokens.size
    scale = float(f32(p.scale))
    qd = (qv[:, heads, :] - p.q_zp).astype(np.float64)
    kk = (k[tokens][:, heads, :] - p.k_zp).astype(np.float64)
    vv = (v[tokens][:, heads, :] - p.v_zp).astype(np.float64)
    s = np.einsum("thd,qhd->hqt", kk, qd) * scale
    pos = np.arange(n)
    masked = (pos[None, :] > (q_pos0 + np.arange(nq))[:, None]) if causal else \
        np.zeros((nq, n), dtype=bool)
    mask = np.broadcast_to(masked[None], s.shape)
    s_m = np.where(mask, -np.inf, s)
    mx = s_m.max(axis=2, keepdims=True)
    e = np.where(mask, 0.0, np.exp(s_m - mx))
    prob = e / e.sum(axis=2, keepdims=True)
    o = np.einsum("hqt,thd->hqd", prob, vv) * 255.0 * float(f32(p.out_scale))
    nb = np.zeros(nq, dtype=np.int64)
    for q0, qbb, n_b in blocks_of(nq, n, q_pos0, causal, qb):
        nb[q0:q0 + qbb] = n_b
    return np.where(mask, 0.0, s), prob, o, masked, nb


def check_rows(res, qv, k, v, tokens, heads, p, causal, q_pos0, cfg):
    """P, pq and o of a MANY result against float64 within the page's bound,
    each row with n_c = ceil(n_b / R) chunks of its block."""
    r = cfg.array_rows
    s_ref, p_ref, o_ref, masked, nb = ref_many(qv, k, v, tokens, heads, p, causal, q_pos0,
                                               cfg.array_rows)
    n_c = np.maximum(1, -(-nb // r))[None, :, None]
    live = ~np.broadcast_to(masked[None], s_ref.shape)
    smax = np.where(live, np.abs(s_ref), 0.0).max(axis=2)[..., None]
    eta = E_EXP + 4.0 * U * smax * 1.01
    eps_l = n_c * eta + (math.log2(r) + 2 * n_c) * U
    eps = (eta + eps_l + E_RECIP + 2 * U) * 1.01
    pm = f32(res.p).astype(np.float64)
    assert np.all(np.abs(pm - p_ref) <= p_ref * eps + TINY)
    p_err = 1.0 / 510 + p_ref * (eps + U) + TINY
    assert np.all(np.abs(res.pq / 255.0 - p_ref) <= p_err)
    vv = np.abs(v[np.asarray(tokens)][:, np.asarray(heads), :] - p.v_zp).astype(np.float64)
    o_err = (abs(float(f32(p.out_scale))) * 255.0 * np.einsum("hqt,thd->hqd", p_err, vv)
             + 2 * U * np.abs(o_ref) + TINY)
    assert np.all(np.abs(f32(res.o).astype(np.float64) - o_ref) <= o_err)
    return p_ref, o_ref, eps, o_err


CASES = [
    # cfg, nq, h, dim, t, causal, q_pos0, keep, seed
    (SMALL, 9, 3, 16, 40, False, 0, None, 1),
    (SMALL, 10, 4, 32, 37, True, 5, None, 2),
    (SMALL, 3, 2, 16, 19, True, 0, [0, 2, 3, 7, 11, 12, 18], 3),
    (SMALL, 6, 4, 16, 48, True, 10, "random", 4),
    (MACRO, 40, 2, 64, 90, True, 20, None, 5),
    (MACRO, 33, 3, 16, 70, False, 0, "random", 6),
]


@pytest.mark.parametrize("cfg, nq, h, dim, t, causal, q_pos0, keep, seed", CASES)
def test_many_rows_against_float64(cfg, nq, h, dim, t, causal, q_pos0, keep, seed):
    qv, k, v = operands(seed, nq, h, dim, t)
    rng = np.random.default_rng(seed)
    if keep == "random":
        tokens = np.sort(rng.choice(t, max(q_pos0 + nq, t // 2), replace=False))
    else:
        tokens = np.arange(t) if keep is None else np.asarray(keep)
    heads = np.arange(h) if h < 3 else np.array([0, 2] + list(range(3, h)))
    p = params(default_scale(dim), q_zp=1, k_zp=-3, v_zp=2)
    res = am.compute_many(TABLE, p, qv, v, tokens, heads, cfg, causal=causal, q_pos0=q_pos0,
                          k=k)
    check_rows(res, qv, k, v, tokens, heads, p, causal, q_pos0, cfg)


def test_blocks_and_positions_of_a_block():
    """A block's rows exist over [0, n_b) only, in chunks of R from position
    0: each block equals the one-block computation on its own keys, the
    positions at or after n_b have P = 0 and s = -inf, and a wholly masked
    chunk inside [0, n_b) takes part (so the block's m, l can differ from a
    row over every position)."""
    cfg = SMALL
    nq, h, dim, t, q_pos0 = 11, 2, 16, 30, 3
    qv, k, v = operands(21, nq, h, dim, t)
    p = params(default_scale(dim))
    tokens = np.arange(t)
    res = am.compute_many(TABLE, p, qv, v, tokens, [0, 1], cfg, causal=True, q_pos0=q_pos0,
                          k=k)
    blocks = blocks_of(nq, t, q_pos0, True, cfg.array_rows)
    assert [b[2] for b in blocks] == [7, 11, 14]
    for q0, qbb, nb in blocks:
        one = am.compute(TABLE, p, qv[q0:q0 + qbb], v[:nb], np.arange(nb), [0, 1],
                         cfg.array_rows, k=k[:nb], causal=True, q_pos0=q_pos0 + q0)
        assert np.array_equal(res.p[:, q0:q0 + qbb, :nb], one.p)
        assert np.array_equal(res.o[:, q0:q0 + qbb], one.o)
        assert np.array_equal(res.m[:, q0:q0 + qbb], one.m)
        assert np.array_equal(res.l[:, q0:q0 + qbb], one.l)
        assert not res.p[:, q0:q0 + qbb, nb:].any()
        assert np.all(res.s[:, q0:q0 + qbb, nb:] == am.NEG_INF)
    # The model's causal rule (t > Q_POS0 + q) against the float64 one.
    check_rows(res, qv, k, v, tokens, [0, 1], p, True, q_pos0, cfg)


def test_keep_list_queries_are_list_positions():
    """With KL_TOKENS query q is the kept token at list position Q_POS0 + q
    and the causal rule compares list positions, which is comparing token
    indices: the result equals a dense command on the kept tokens' rows."""
    cfg = SMALL
    h, dim, t = 2, 16, 30
    tokens = np.array([1, 4, 5, 9, 10, 14, 20, 22, 27, 29])
    q_pos0, nq = 3, 6
    qv, k, v = operands(31, nq, h, dim, t)
    p = params(default_scale(dim))
    res = am.compute_many(TABLE, p, qv, v, tokens, [0, 1], cfg, causal=True, q_pos0=q_pos0,
                          k=k)
    dense = am.compute_many(TABLE, p, qv, v[tokens], np.arange(tokens.size), [0, 1], cfg,
                            causal=True, q_pos0=q_pos0, k=k[tokens])
    for name in ("p", "pq", "o", "tok_delta"):
        assert np.array_equal(getattr(res, name), getattr(dense, name)), name
    # Token-index form of the rule: key i_t excluded when i_t > i_(Q_POS0+q).
    excl = tokens[None, :] > tokens[q_pos0 + np.arange(nq)][:, None]
    assert not res.p[:, excl].any() and res.p[:, ~excl].all()


def scalar_token_delta(p, blocks, hk):
    """The page's token order with float32 scalars: pairs in walk order
    (blocks ascending, kept heads ascending), the block's queries ascending,
    over the pairs whose n_b is above the position."""
    n = p.shape[2]
    out = [np.float32(0.0)] * n
    pv = f32(p)
    for q0, qbb, nb in blocks:
        for i in range(hk):
            for qq in range(q0, q0 + qbb):
                for t in range(nb):
                    out[t] = np.float32(out[t] + pv[i, qq, t])
    return np.array(out, dtype=np.float32)


def scalar_head_table(o, flags, blocks, hk, start):
    """The page's head order with float32 scalars: per pair in walk order,
    D updates (d ascending) of the sum over the block's queries ascending,
    a flagged row adding +0, then one update per flagged row (sum over d)."""
    tab = [np.float32(x) for x in f32(start)]
    mag = np.abs(f32(o))
    for q0, qbb, nb in blocks:
        for i in range(hk):
            for dd in range(o.shape[2]):
                cs = np.float32(0.0)
                for qq in range(q0, q0 + qbb):
                    cs = np.float32(cs + (np.float32(0.0) if flags[i, qq] else mag[i, qq, dd]))
                tab[i] = np.float32(tab[i] + cs)
            for qq in range(q0, q0 + qbb):
                if flags[i, qq]:
                    cs = np.float32(0.0)
                    for dd in range(o.shape[2]):
                        cs = np.float32(cs + mag[i, qq, dd])
                    tab[i] = np.float32(tab[i] + cs)
    return np.array(tab, dtype=np.float32)


@pytest.mark.parametrize("nibble", [False, True])
def test_importance_orders(nibble):
    cfg = SMALL
    nq, h, dim, t, q_pos0 = 10, 3, 16, 26, 2
    qv, k, v = operands(41, nq, h, dim, t)
    p = params(default_scale(dim))
    heads = np.array([0, 2])
    if nibble:
        p = median_threshold(p, qv, v, k, heads, cfg, causal=True, q_pos0=q_pos0)
    keys = dict(zip(("k_hi", "k_lo"), am.split_planes(k))) if nibble else dict(k=k)
    res = am.compute_many(TABLE, p, qv, v, np.arange(t), heads, cfg, causal=True,
                          q_pos0=q_pos0, **keys)
    blocks = blocks_of(nq, t, q_pos0, True, cfg.array_rows)
    if nibble:
        assert res.flags.any() and not res.flags.all()
    assert np.array_equal(f32(res.tok_delta), scalar_token_delta(res.p, blocks, heads.size))
    start = np.array([0x3F800000, 0x40000000], dtype=np.uint32)
    tab = start.copy()
    for i in range(heads.size):
        for x in res.head_updates[i]:
            tab[i] = am.fp.fp32_add(tab[i], x)
    want = scalar_head_table(res.o, res.flags, blocks, heads.size, start)
    assert np.array_equal(f32(tab), want)
    if nibble:
        # The unflagged rows carry the high plane's scores: the float64
        # bounds are for INT8 keys (below, without NIBBLE).
        return
    # Both sums against float64 within the page's bounds.
    p_ref, o_ref, eps, o_err = check_rows(res, qv, k, v, np.arange(t), heads, p, True, q_pos0,
                                          cfg)
    n_add = heads.size * nq
    tok_ref = p_ref.sum(axis=(0, 1))
    tok_err = (eps * p_ref + TINY).sum(axis=(0, 1)) + 1.01 * n_add * U * tok_ref
    assert np.all(np.abs(f32(res.tok_delta) - tok_ref) <= tok_err)
    head_ref = np.abs(o_ref).sum(axis=(1, 2))
    b_h = o_err.sum(axis=(1, 2))
    head_got = f32(tab).astype(np.float64) - f32(start)
    assert np.all(np.abs(head_got - head_ref) <= b_h + nq * dim * U * (head_ref + b_h) + 4 * U)


def test_flagged_rows_recomputed_per_row():
    """NIBBLE: each (query, head) row is flagged on its own l (high plane,
    over its block's positions); a flagged row's scores, state, P and
    output are those of full-precision keys, an unflagged row's those of
    the high plane alone."""
    cfg = SMALL
    nq, h, dim, t, q_pos0 = 7, 2, 16, 22, 4
    qv, k, v = operands(51, nq, h, dim, t)
    k_hi, k_lo = am.split_planes(k)
    kw = dict(causal=True, q_pos0=q_pos0)
    p = median_threshold(params(default_scale(dim)), qv, v, k, [0, 1], cfg, **kw)
    res = am.compute_many(TABLE, p, qv, v, np.arange(t), [0, 1], cfg, k_hi=k_hi, k_lo=k_lo,
                          **kw)
    full = am.compute_many(TABLE, p, qv, v, np.arange(t), [0, 1], cfg, k=k, **kw)
    high = am.compute_many(TABLE, p, qv, v, np.arange(t), [0, 1], cfg, k=16 * k_hi, **kw)
    assert res.flags.any() and not res.flags.all()
    assert np.array_equal(res.flags, f32(high.l) > f32(p.l_thr))
    assert np.array_equal(res.l_hi, high.l)
    sel = res.flags
    for name in ("m", "l"):
        assert np.array_equal(getattr(res, name), np.where(sel, getattr(full, name),
                                                           getattr(high, name))), name
    for name in ("p", "pq", "o"):
        a, b = getattr(full, name), getattr(high, name)
        assert np.array_equal(getattr(res, name), np.where(sel[..., None], a, b)), name


def test_work_area_regions():
    """The MANY work area of the page's table, in its order, 64-byte
    aligned, regions of size 0 left out."""
    f = dict(many=True, h=4, dim=16, nibble=True, imp=True)
    cfg = SMALL  # RC = 8, QB = 4
    regs = am.work_regions(f, cfg, 19)  # NC = 3, TP = 24
    ks = 32 + 8
    want = [("k", 24 * ks), ("v", 24 * 64), ("score", 2 * 4 * 4 * 24), ("state", 2 * 8 * 4),
            ("p", 2 * 4 * 24), ("records", 16 * 4 + 16 * 16 + 16 * 4), ("delta", 4 * 24),
            ("low_plane", 24 * 8), ("low_score", 4 * 24)]
    assert [(n, s) for n, _, s in regs] == want
    off = 0
    for (_, o, s) in regs:
        assert o == -(-off // 64) * 64
        off = o + s
    f.update(nibble=False, imp=False)
    assert [n for n, _, _ in am.work_regions(f, cfg, 19)] == ["k", "v", "score", "state", "p",
                                                              "records"]


def many_model(mode=True):
    model = new_model()
    model.cfg = dataclasses.replace(model.cfg, attn_many=mode)
    return model


def test_command_outputs_and_tables():
    """A MANY command through the model's execution: O rows of every query
    (pruned head untouched), the token table at the kept tokens and the
    head table by the page's orders."""
    h, dim, t, nq, q_pos0 = 4, 16, 40, 6, 2
    qv, k, v = operands(61, nq, h, dim, t)
    p = params(default_scale(dim), v_zp=-2, out_zp=3)
    model = many_model()
    load(model, qv, k, v, p)
    tokens = [1, 2, 5, 8, 13, 21, 22, 30, 38, 39]
    model.spad_write(KL_BASE + (1 << KL_SHIFT), d.keep_slot(tokens, head_mask=0b1101))
    sts = run(model, [d.imp_clear(1, t, h), desc(h, dim, t, nq=nq, many=True, causal=True,
                                                 q_pos0=q_pos0, imp=True, kl=1, kl_tokens=True,
                                                 kl_heads=True)])
    assert sts == [d.ST_OK]
    heads = [0, 2, 3]
    res = am.compute_many(TABLE, p, qv, v, tokens, heads, model.cfg, causal=True,
                          q_pos0=q_pos0, k=k)
    out = am.store_bytes(res.o, d.OUT_INT8, True, p.out_zp)
    got = np.frombuffer(model.spad_read(OADDR, nq * h * dim), np.uint8).reshape(nq, h, dim)
    for i, hh in enumerate(heads):
        assert np.array_equal(got[:, hh], out[i])
    assert np.all(got[:, 1] == SENT)
    assert np.array_equal(model.imp.tok[tokens], res.tok_delta)
    blocks = blocks_of(nq, len(tokens), q_pos0, True, model.cfg.array_rows)
    want = scalar_head_table(res.o, res.flags, blocks, len(heads), np.zeros(3, np.uint32))
    assert np.array_equal(f32(model.imp.head[heads]), want)
    assert model.imp.l == 1
    regs = am.work_regions(am.decode(d.words_of(desc(h, dim, t, nq=nq, many=True, imp=True))),
                           model.cfg, len(tokens))
    end = regs[-1][1] + regs[-1][2]
    assert not model.spad_care(WORK, WORK + end).any()


@pytest.mark.parametrize("name", ["q_pos0_past_count", "nibble_h_t", "work_outside",
                                  "legal_q_pos0_at_count"])
def test_many_descriptor_errors(name):
    h, dim, t = 2, 16, 30
    qv, k, v = operands(71, 4, h, dim, t)
    p = params(default_scale(dim))
    model = many_model()
    load(model, qv, k, v, p, nibble=name == "nibble_h_t")
    tokens = list(range(0, 30, 3))  # COUNT 10
    model.spad_write(KL_BASE, d.keep_slot(tokens))
    kl = dict(kl=0, kl_tokens=True)
    if name == "q_pos0_past_count":
        w = desc(h, dim, t, nq=4, q_pos0=7, many=True, **kl)
    elif name == "legal_q_pos0_at_count":
        w = desc(h, dim, t, nq=4, q_pos0=6, many=True, **kl)
    elif name == "nibble_h_t":
        model.cfg = dataclasses.replace(model.cfg, max_tokens=65535 // 2 + 1, max_heads=4)
        w = desc(4, dim, 16384, nq=1, many=True, nibble=True)
    else:
        w = desc(h, dim, t, nq=4, many=True, work=16 * 1024 - 1024)
    want = d.ST_OK if name.startswith("legal") else d.ST_DESC_ERR
    if name == "nibble_h_t":
        # H * T' = 65536 is above 65535: refused before anything is read.
        assert am.execute(model, d.words_of(w))[0] == d.ST_DESC_ERR
        return
    assert run(model, [w]) == [want]


@pytest.mark.parametrize("mode, nibble, imp, want", [
    (False, False, False, d.ST_DESC_ERR), ("dense", False, False, d.ST_OK),
    ("dense", True, False, d.ST_DESC_ERR), ("dense", False, True, d.ST_DESC_ERR),
    (True, True, True, d.ST_OK)])
def test_release_built_set(mode, nibble, imp, want):
    """``attn_many``: no MANY, MANY without NIBBLE and IMP_EN (the page's
    release: those two complete with DESC_ERR before any sub-command), or
    every MANY command."""
    h, dim, t = 2, 16, 12
    qv, k, v = operands(81, 5, h, dim, t)
    p = params(default_scale(dim))
    model = many_model(mode)
    load(model, qv, k, v, p, nibble=nibble)
    body = [d.imp_clear(1, t, h)] if imp else []
    sts = run(model, body + [desc(h, dim, t, nq=5, many=True, nibble=nibble, imp=imp)])
    assert sts == [want]
    written = model.spad_read(OADDR, 4) != bytes([SENT]) * 4
    assert written == (want == d.ST_OK)


def test_refetch_error_in_pair_order():
    """A MANY refetch that answers SLVERR: the pairs with a flagged row are
    refetched in walk order, each over its block's positions; the first
    failing burst fails the command (DMA event, then REFETCH with K_LO +
    h*D/2), and an error on a position no flagged pair fetches is never
    read."""
    h, dim, t, nq, q_pos0 = 2, 16, 24, 8, 0
    qv, k, v = operands(91, nq, h, dim, t)
    p = params(default_scale(dim) * 40, l_thr=0.5)  # every row flagged
    model = many_model()
    model.faults.sev[d.FLT_DESC] = d.SEV_ABORT
    load(model, qv, k, v, p, nibble=True)
    row = h * dim // 2
    bad = KLOMEM + 5 * row + 1 * (dim // 2)  # token 5, head 1
    model.axi_error(bad, bad + dim // 2, "slverr", "read")
    assert run(model, [desc(h, dim, t, nq=nq, many=True, causal=True, nibble=True)]) == \
        [d.ST_AXI_SLVERR]
    ev = model.faults.events
    assert [e.src for e in ev] == [d.FLT_DMA_RD, d.FLT_REFETCH]
    assert ev[1].info == KLOMEM + 1 * (dim // 2)
    # Causal, blocks of 4 from Q_POS0 0: n_b = 4 and 8, so token 12 of the
    # low plane is never fetched and its error is never seen.
    model = many_model()
    load(model, qv, k, v, p, nibble=True)
    bad = KLOMEM + 12 * row
    model.axi_error(bad, bad + row, "slverr", "read")
    assert run(model, [desc(h, dim, t, nq=nq, many=True, causal=True, nibble=True)]) == \
        [d.ST_OK]


def test_every_row_has_an_unmasked_key():
    """Position 0 is never after a query's position, so no MANY row has
    m = -inf, whatever Q_POS0 and the causal rule."""
    qv, k, v = operands(3, 9, 2, 16, 20)
    res = am.compute_many(TABLE, params(default_scale(16)), qv, v, np.arange(20), [0, 1], SMALL,
                          causal=True, q_pos0=0, k=k)
    assert np.all(res.m != am.NEG_INF)
