"""Self-tests of the model's VEC sub-operations of the attention sequencer
(attention sequencer page, "VEC sub-operations" and "Numerics"): ATT_P1
from the stored state and with ATT_INIT, with B_MODE 1 low-plane scores
(``a + b`` stored to C), ATT_FLAG, ATT_P2 and ATT_IMP with and without
ATT_KLIST (the token table update), ATT_IMP with MANY and DELTA (several
rows, INIT_FROM values, ROW_MASK, CAUSAL) and with STREAM (VALID, with and
without ATT_KLIST), each against an independent scalar formulation in
float32 (exp and recip are the vector unit's function-table
evaluations, taken from ``nh_vec``), the ROW_MASK rules, the regions each
operation needs and the descriptor errors (with the MANY rules of
ATT_IMP); and the composition of the MANY IMP(j) and TS sub-commands into
the token importance of the model's MANY ATTN; a poisoned state word.

Run: python3 -m pytest -q dv/model/test_vec_att_model.py
"""

import dataclasses
import struct
import sys
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from model import nh_attn_model as am  # noqa: E402
from model import nh_desc as d  # noqa: E402
from model import nh_model  # noqa: E402
from model import nh_vec  # noqa: E402
from model import nh_vec_att as va  # noqa: E402

RING_BASE = 0x10000
REC = 0x30000
A_ADDR, B_ADDR, C_ADDR, P_ADDR, L_ADDR = 0x0000, 0x0800, 0x1000, 0x1800, 0x1900
A_STRIDE = 0x100
NEG_INF = np.float32(-np.inf)
FILL = 0x5A


def image_words():
    return [int(line, 16) for line in (ROOT / "sw" / "ftab" / "nh_ftab_image.hex").read_text(
        encoding="ascii").splitlines() if line and not line.startswith("#")]


def new_model(loaded=True):
    cfg = dataclasses.replace(nh_model.ModelConfig.smallcell(mem_size=1 << 20), vector_ops=True)
    model = nh_model.NpuModel(cfg)
    if loaded:
        model.ftab.words[:] = np.array(image_words(), dtype=np.uint64)
        model.ftab.loaded = [True] * d.FTAB_REGIONS
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    model.faults.sev[d.FLT_FTAB] = d.SEV_LOG
    return model


def run(model, body, job=1, clear=False):
    view = d.Ring(RING_BASE, 64)
    model.setup_ring(0, view.base, 64)
    pre = [d.imp_clear(job, 256, 4)] if clear else []
    model.doorbell(0, view.push(model, [d.job_begin(job)] + pre + list(body)
                                + [d.job_end(job, REC)]))
    model.run()
    return [e.status for e in model.log if e.op == "VEC"]


def f32(x):
    return np.float32(x)


def bits(x):
    return int(np.array([x], np.float32).view(np.uint32)[0])


def val(b):
    return np.array([b], np.uint32).view(np.float32)[0]


def fexp(model, x):
    return val(nh_vec.f_exp(model.ftab, np.array([bits(x)], np.uint32))[0])


def frecip(model, x):
    return val(nh_vec.f_recip(model.ftab, np.array([bits(x)], np.uint32))[0])


# ------------------------------------------------ independent scalar formulation


def tree(values):
    """Pairwise tree sum in float32, position 2i left of 2i+1."""
    vals = list(values)
    while len(vals) > 1:
        vals = [f32(vals[i] + vals[i + 1]) for i in range(0, len(vals), 2)]
    return vals[0]


def ref_pass1(model, s_row, r, m, l_sum):
    """One row's pass 1 over chunks of ``r`` from (m, l)."""
    for c0 in range(0, len(s_row), r):
        blk = list(s_row[c0:c0 + r])
        m_new = max([m] + blk)
        if m_new == NEG_INF:
            continue
        e = [fexp(model, f32(x - m_new)) for x in blk] + [f32(0.0)] * (r - len(blk))
        cs = tree(e)
        l_sum = f32(f32(l_sum * fexp(model, f32(m - m_new))) + cs)
        m = m_new
    return m, l_sum


def ref_p(model, s_row, m, l_sum):
    if m == NEG_INF:
        return [f32(0.0)] * len(s_row)
    rl = frecip(model, l_sum)
    return [f32(fexp(model, f32(x - m)) * rl) for x in s_row]


def ref_pq(p):
    return int(np.clip(np.rint(np.float64(f32(p * f32(255.0)))), 0, 255))


def put_state(model, rows, rng):
    m = [f32(rng.uniform(-2, 2)) for _ in range(rows)]
    l_sum = [f32(rng.uniform(0.5, 6)) for _ in range(rows)]
    for r in range(rows):
        model.spad_write(P_ADDR + 8 * r, struct.pack("<ff", m[r], l_sum[r]))
    return m, l_sum


def get_state(model, rows):
    return [struct.unpack("<ff", model.spad_read(P_ADDR + 8 * r, 8)) for r in range(rows)]


def put_scores(model, addr, si):
    for r in range(si.shape[0]):
        model.spad_write(addr + r * A_STRIDE, si[r].astype("<i4").tobytes())


SCALE = f32(1.0 / 3000.0)


@pytest.mark.parametrize("init, with_b, cols", [(True, False, 8), (False, False, 6),
                                                (True, True, 11), (False, True, 3)])
def test_att_p1(init, with_b, cols):
    rng = np.random.default_rng(100 + cols)
    rows, mask = 4, 0b1011
    model = new_model()
    si_a = rng.integers(-9000, 9000, (rows, cols))
    si_b = rng.integers(0, 4000, (rows, cols))
    put_scores(model, A_ADDR, si_a)
    if with_b:
        put_scores(model, B_ADDR, si_b)
    model.spad_write(C_ADDR, bytes([FILL]) * (rows * A_STRIDE))
    m0, l0 = put_state(model, rows, rng)
    before = model.spad_read(P_ADDR, 8 * rows)
    desc = va.att_vec(1, "att_p1", rows, cols, a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR,
                      scale=SCALE, row_mask=mask, init=init,
                      b=B_ADDR if with_b else None, b_stride=A_STRIDE, c=C_ADDR if with_b else 0,
                      c_stride=A_STRIDE if with_b else 0)
    assert run(model, [desc]) == [d.ST_OK]
    got = get_state(model, rows)
    for r in range(rows):
        if not mask >> r & 1:
            assert model.spad_read(P_ADDR + 8 * r, 8) == before[8 * r:8 * r + 8]
            if with_b:
                assert model.spad_read(C_ADDR + r * A_STRIDE, 4 * cols) == bytes([FILL]) * (
                    4 * cols)
            continue
        si = si_a[r] + si_b[r] if with_b else si_a[r]
        s_row = [f32(f32(x) * SCALE) for x in si]
        start = (NEG_INF, f32(0.0)) if init else (m0[r], l0[r])
        m, l_sum = ref_pass1(model, s_row, 4, *start)
        assert bits(got[r][0]) == bits(m) and bits(got[r][1]) == bits(l_sum), r
        if with_b:
            stored = np.frombuffer(model.spad_read(C_ADDR + r * A_STRIDE, 4 * cols), "<i4")
            assert np.array_equal(stored, si)


def test_att_p1_in_chunks_equals_one_pass():
    """ATT_P1 over a row in two commands (the second from the stored state)
    equals one ATT_INIT pass over the whole row when the split is at a
    multiple of R."""
    rng = np.random.default_rng(7)
    rows, cols = 3, 16
    si = rng.integers(-9000, 9000, (rows, cols))
    one, two = new_model(), new_model()
    for model in (one, two):
        put_scores(model, A_ADDR, si)
    common = dict(a_stride=A_STRIDE, p=P_ADDR, scale=SCALE)
    run(one, [va.att_vec(1, "att_p1", rows, cols, a=A_ADDR, init=True, **common)])
    run(two, [va.att_vec(1, "att_p1", rows, 8, a=A_ADDR, init=True, **common),
              va.att_vec(1, "att_p1", rows, 8, a=A_ADDR + 32, **common)])
    assert one.spad_read(P_ADDR, 8 * rows) == two.spad_read(P_ADDR, 8 * rows)


def test_att_flag():
    model = new_model(loaded=False)  # ATT_FLAG needs no table region
    rows = 4
    l_vals = [f32(1.0), f32(2.5), f32(np.nan), f32(4.0)]
    for r in range(rows):
        model.spad_write(P_ADDR + 8 * r, struct.pack("<ff", 0.5, l_vals[r]))
    before = bytes(model.spad_np)
    thr = f32(2.0)
    desc = va.att_vec(1, "att_flag", rows, 1, p=P_ADDR, scale=thr, row_mask=0b0111)
    assert run(model, [desc]) == [d.ST_OK]
    expect = sum(1 << r for r in range(rows) if 0b0111 >> r & 1 and l_vals[r] > thr)
    assert model.att_flags == expect == 0b0010
    assert bytes(model.spad_np) == before  # nothing written


def test_att_p2_and_imp():
    rng = np.random.default_rng(33)
    rows, cols, mask = 4, 13, 0b1101
    model = new_model()
    si = rng.integers(-9000, 9000, (rows, cols))
    put_scores(model, A_ADDR, si)
    state = []
    for r in range(rows):
        s_row = [f32(f32(x) * SCALE) for x in si[r]]
        state.append(ref_pass1(model, s_row, 4, NEG_INF, f32(0.0)))
    state[3] = (NEG_INF, f32(0.0))  # a row without an unmasked key
    for r in range(rows):
        model.spad_write(P_ADDR + 8 * r, struct.pack("<ff", *state[r]))
    model.spad_write(C_ADDR, bytes([FILL]) * (rows * 64))
    p2 = va.att_vec(1, "att_p2", rows, cols, a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR,
                    scale=SCALE, row_mask=mask, c=C_ADDR, c_stride=64)
    keep = [3, 4, 9, 10, 11, 20, 21, 40, 41, 42, 43, 100, 255]
    model.spad_write(L_ADDR, np.array(keep, "<u2").tobytes())
    imp = va.att_vec(1, "att_imp", rows, cols, a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR,
                     scale=SCALE, row_mask=mask)
    imp_kl = va.att_vec(1, "att_imp", rows, cols, a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR,
                        scale=SCALE, row_mask=mask, b=L_ADDR, klist=True)
    assert run(model, [p2, imp, imp_kl], clear=True) == [d.ST_OK] * 3
    delta = [f32(0.0)] * cols
    for r in range(rows):
        row = model.spad_read(C_ADDR + 64 * r, cols)
        if not mask >> r & 1:
            assert row == bytes([FILL]) * cols
            continue
        s_row = [f32(f32(x) * SCALE) for x in si[r]]
        p = ref_p(model, s_row, *state[r])
        assert list(row) == [ref_pq(x) for x in p], r
        delta = [f32(a + b) for a, b in zip(delta, p)]
    tok = np.zeros(256, dtype=np.float32)
    for t in range(cols):
        tok[t] = f32(tok[t] + delta[t])
    for t, x in zip(keep, delta):
        tok[t] = f32(tok[t] + x)
    assert np.array_equal(model.imp.tok.view(np.float32), tok)
    assert model.imp.l == 0  # the layer count is the sequencer's imp_layer_done


DELTA_ADDR = 0x2000


def ref_p_masked(model, s_row, m, l_sum, r, qpos, causal):
    """``ref_p`` with the positions ``t > qpos + r`` masked (P = +0)."""
    p = ref_p(model, s_row, m, l_sum)
    return [f32(0.0) if causal and t > qpos + r else x for t, x in enumerate(p)]


def row_states(model, si, rows, rng):
    """A pass-1 state per row from its scores (row 2 from a random state, a
    last row of four without an unmasked key), written at P."""
    state = []
    for r in range(rows):
        s_row = [f32(f32(x) * SCALE) for x in si[r]]
        start = (f32(rng.uniform(-1, 1)), f32(rng.uniform(0.5, 2))) if r == 2 else (
            NEG_INF, f32(0.0))
        state.append(ref_pass1(model, s_row, 4, *start))
    if rows == 4:
        state[3] = (NEG_INF, f32(0.0))
    for r in range(rows):
        model.spad_write(P_ADDR + 8 * r, struct.pack("<ff", *state[r]))
    return state


@pytest.mark.parametrize("rows, cols, init_from, mask, causal, qpos", [
    (4, 13, 0, 0xF, False, 0),
    (4, 12, 7, 0b1011, True, 3),
    (3, 9, 9, 0x7, True, 0),
    (2, 5, 20, 0x3, False, 0),
    (4, 8, 4, 0x0, False, 0),
    (1, 1, 1, 0x1, True, 0),
])
def test_att_imp_delta(rows, cols, init_from, mask, causal, qpos):
    """ATT_IMP with MANY and DELTA: per position the sum over the rows taking
    part, ascending, from the delta buffer's word below INIT_FROM and from
    +0 at and after it, each add fl, CAUSAL positions adding +0; written
    back as whole words (an odd COLS's last word has +0 in its upper half),
    nothing else written, no token update."""
    rng = np.random.default_rng(500 + 16 * rows + cols)
    model = new_model()
    si = rng.integers(-9000, 9000, (rows, cols))
    put_scores(model, A_ADDR, si)
    state = row_states(model, si, rows, rng)
    words = 2 * -(-cols // 2)
    old = np.float32(rng.uniform(0.0, 3.0, words + 2))
    model.spad_write(DELTA_ADDR, old.tobytes())
    before = bytearray(model.spad_np)
    desc = va.att_vec(1, "att_imp", rows, cols, a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR,
                      scale=SCALE, row_mask=mask, many=True, causal=causal, qpos=qpos,
                      delta=DELTA_ADDR, init_from=init_from)
    assert run(model, [desc], clear=True) == [d.ST_OK]
    acc = [old[t] if t < init_from else f32(0.0) for t in range(cols)]
    for r in range(rows):
        if not mask >> r & 1:
            continue
        s_row = [f32(f32(x) * SCALE) for x in si[r]]
        p = ref_p_masked(model, s_row, *state[r], r, qpos, causal)
        acc = [f32(a + b) for a, b in zip(acc, p)]
    expect = np.array(acc + [f32(0.0)] * (words - cols), np.float32)
    got = np.frombuffer(model.spad_read(DELTA_ADDR, 4 * words), np.float32)
    assert np.array_equal(got.view(np.uint32), expect.view(np.uint32))
    after = bytearray(model.spad_np)
    after[DELTA_ADDR:DELTA_ADDR + 4 * words] = before[DELTA_ADDR:DELTA_ADDR + 4 * words]
    assert after == before  # nothing else written
    assert not model.imp.tok.any()  # no token update


@pytest.mark.parametrize("klist, valid, cols, mask", [
    (False, 13, 13, 0x0), (False, 5, 11, 0x1), (True, 9, 9, 0x0), (True, 3, 12, 0x1),
    (False, 0, 4, 0x0), (True, 20, 7, 0x0)])
def test_att_imp_stream(klist, valid, cols, mask):
    """ATT_IMP with MANY and STREAM: position ``t`` adds the FP32 word at
    ``A + 4t`` (``t < VALID``) or +0 to token ``t`` (ATT_KLIST: ``B[t]``); no
    function-table region is needed; ROW_MASK plays no part."""
    rng = np.random.default_rng(700 + cols + valid)
    model = new_model(loaded=False)
    values = np.float32(rng.uniform(0.0, 2.0, cols))
    model.spad_write(A_ADDR, values.tobytes())
    keep = sorted(int(x) for x in rng.choice(256, cols, replace=False))
    model.spad_write(L_ADDR, np.array(keep, "<u2").tobytes())
    start = np.float32(rng.uniform(0.0, 1.0, 256))
    before = bytes(model.spad_np)
    desc = va.att_vec(1, "att_imp", 1, cols, a=A_ADDR, a_stride=0, p=0, scale=0,
                      row_mask=mask, many=True, stream=True, valid=valid,
                      b=L_ADDR if klist else None, klist=klist)
    # Tables with nonzero token scores (an IMP_LOAD's result), then the
    # STREAM alone on them.
    model.imp.clear(256, 4, 0)
    model.imp.tok[:] = start.view(np.uint32)
    res = va.execute_att(model.spad_np, model._spad_indet, model.ftab, model.imp,
                         d.words_of(desc), model.cfg)
    assert res.status == d.ST_OK
    tok = start.copy()
    tokens = keep if klist else list(range(cols))
    for t in range(cols):
        x = values[t] if t < valid else f32(0.0)
        tok[tokens[t]] = f32(tok[tokens[t]] + x)
    assert np.array_equal(model.imp.tok, tok.view(np.uint32))
    assert [u[0] for u in res.tok_updates] == tokens
    assert bytes(model.spad_np) == before


def test_delta_and_stream_compose_to_many_token_importance():
    """The MANY sub-commands IMP(j) (ATT_IMP with DELTA, INIT_FROM the
    previous block's n_b for a block's first kept head, n_b for the others)
    and TS (STREAM over T' positions, VALID n_max, ATT_KLIST) of the
    attention sequencer page, "Many queries (prefill)", applied to the
    model's own scores and pass-1 states of a causal MANY command, give the
    token importance of that command (``nh_attn_model.compute_many``) bit
    for bit."""
    rng = np.random.default_rng(909)
    model = new_model()
    cfg = model.cfg
    h, dim, t, nq, q_pos0 = 3, 8, 14, 10, 1
    heads = np.array([0, 2])
    tokens = np.array(sorted(int(x) for x in rng.choice(200, t, replace=False)))
    qv = rng.integers(-128, 128, (nq, h, dim))
    k = rng.integers(-128, 128, (256, h, dim))
    v = rng.integers(-128, 128, (256, h, dim))
    params = am_params()
    res = am.compute_many(model.ftab, params, qv, v, tokens, heads, cfg, causal=True,
                          q_pos0=q_pos0, k=k)
    qb = am.query_block(cfg)
    blocks = am.many_blocks(nq, t, q_pos0, True, qb)
    prev_nb = 0
    for q0, qbb, nb in blocks:
        for i, _ in enumerate(heads):
            for r in range(qbb):
                model.spad_write(A_ADDR + r * A_STRIDE,
                                 res.si[i, q0 + r, :nb].astype("<i4").tobytes())
                model.spad_write(P_ADDR + 8 * r, struct.pack("<II", int(res.m[i, q0 + r]),
                                                             int(res.l[i, q0 + r])))
            init_from = prev_nb if i == 0 else nb
            desc = va.att_vec(1, "att_imp", qbb, nb, a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR,
                              scale=params.scale, row_mask=(1 << qbb) - 1, many=True,
                              causal=True, qpos=q_pos0 + q0, delta=DELTA_ADDR,
                              init_from=init_from)
            out = va.execute_att(model.spad_np, model._spad_indet, model.ftab, model.imp,
                                 d.words_of(desc), cfg)
            assert out.status == d.ST_OK
        prev_nb = nb
    model.spad_write(L_ADDR, tokens.astype("<u2").tobytes())
    model.imp.clear(256, h, 0)
    ts = va.att_vec(1, "att_imp", 1, t, a=DELTA_ADDR, p=0, scale=0, row_mask=0, many=True,
                    stream=True, valid=blocks[-1][2], b=L_ADDR, klist=True)
    out = va.execute_att(model.spad_np, model._spad_indet, model.ftab, model.imp,
                         d.words_of(ts), cfg)
    assert out.status == d.ST_OK
    expect = np.zeros(256, dtype=np.uint32)
    expect[tokens] = res.tok_delta
    assert np.array_equal(model.imp.tok, expect)


def am_params():
    return am.AttnParams(bits(f32(1.0 / 2000.0)), 0x7F800000, bits(f32(1.0 / 255)), 3, -2, 1,
                         0)


MANY_ERRORS = {
    "DELTA and STREAM": dict(delta=DELTA_ADDR, stream=True, rows=1, scale=0, p=0),
    "STREAM with ROWS 2": dict(stream=True, rows=2, scale=0, p=0),
    "STREAM with CAUSAL": dict(stream=True, rows=1, scale=0, p=0, causal=True),
    "STREAM with SCALE": dict(stream=True, rows=1, p=0),
    "STREAM with P": dict(stream=True, rows=1, scale=0),
    "DELTA with ATT_KLIST": dict(delta=DELTA_ADDR, b=L_ADDR, klist=True),
    "DELTA buffer not a multiple of 8": dict(delta=DELTA_ADDR + 4),
    "VALID without DELTA or STREAM": dict(valid=3),
    "QPOS without CAUSAL": dict(qpos=2),
    "ROWS above ARRAY_ROWS": dict(rows=5),
    "DELTA without MANY": dict(many=False, delta=DELTA_ADDR),
}


@pytest.mark.parametrize("name", sorted(MANY_ERRORS))
def test_many_descriptor_errors(name):
    """The MANY rules of ATT_IMP (attention sequencer page, "VEC
    sub-operations", MANY fields)."""
    args = dict(rows=2, a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR, scale=SCALE, many=True)
    args.update(MANY_ERRORS[name])
    rows = args.pop("rows")
    model = new_model()
    before = bytes(model.spad_np)
    desc = va.att_vec(1, "att_imp", rows, 6, **args)
    assert run(model, [desc], clear=True) == [d.ST_DESC_ERR]
    assert bytes(model.spad_np) == before
    w = d.words_of(va.att_vec(1, "att_imp", 2, 6, a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR,
                              scale=SCALE, many=True, causal=True, qpos=1))
    for word, value in ((d.VEC_MANY_WORD, w[d.VEC_MANY_WORD] | 1 << 4),
                        (d.VEC_QPOS_WORD, 1 << 17), (d.VEC_DELTA_WORD, 8)):
        bad = list(w)
        bad[word] = value
        assert run(new_model(), [d.raw(bad)], clear=True) == [d.ST_DESC_ERR]


def test_regions_needed():
    model = new_model(loaded=False)
    model.ftab.loaded[nh_vec.R_EXP2] = True
    common = dict(a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR, c=C_ADDR, c_stride=64)
    sts = run(model, [va.att_vec(1, "att_p1", 2, 4, init=True, a=A_ADDR, a_stride=A_STRIDE,
                                 p=P_ADDR),
                      va.att_vec(1, "att_p2", 2, 4, **common),
                      va.att_vec(1, "att_imp", 2, 4, a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR)],
              clear=True)
    assert sts == [d.ST_OK, d.ST_FTAB, d.ST_FTAB]
    assert model.faults.events[-1].src == d.FLT_FTAB
    assert model.faults.events[-1].info & 0xFF == 1 << nh_vec.R_RECIP


def _with(desc, word, value, mask=0xFFFFFFFF):
    w = d.words_of(desc)
    w[word] = (w[word] & ~mask) | value
    return d.raw(w)


def _p1(**kw):
    args = dict(a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR)
    args.update(kw)
    return va.att_vec(1, "att_p1", 2, 4, **args)


def _p2(**kw):
    args = dict(a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR, c=C_ADDR, c_stride=64)
    args.update(kw)
    return va.att_vec(1, "att_p2", 2, 4, **args)


ERRORS = {
    "ROWS zero": lambda: va.att_vec(1, "att_p1", 0, 4, a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR),
    "ROWS above MAX_HEADS": lambda: va.att_vec(1, "att_p1", 5, 4, a=A_ADDR, a_stride=A_STRIDE,
                                               p=P_ADDR),
    "COLS zero": lambda: va.att_vec(1, "att_p2", 2, 0, a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR,
                                    c=C_ADDR, c_stride=64),
    "FLAG COLS 2": lambda: va.att_vec(1, "att_flag", 2, 2, p=P_ADDR),
    "P1 A_FMT FP32": lambda: _with(_p1(), d.VEC_CTRL_WORD, d.VF_FP32 << 8, 0x3 << 8),
    "P1 B_FMT not INT32": lambda: _with(_p1(b=B_ADDR, b_stride=64, c=C_ADDR, c_stride=64),
                                        d.VEC_CTRL_WORD, d.VF_FP32 << 10, 0x3 << 10),
    "P1 with B, OUT_FMT not INT32": lambda: _with(_p1(b=B_ADDR, b_stride=64, c=C_ADDR,
                                                      c_stride=64), d.VEC_CTRL_WORD, 0,
                                                  0x3 << 12),
    "P1 without B, OUT_FMT INT32": lambda: _with(_p1(), d.VEC_CTRL_WORD, d.VF_INT32 << 12,
                                                 0x3 << 12),
    "P2 with B_MODE": lambda: _with(_p2(), d.VEC_CTRL_WORD, 1 << 17, 0x3 << 17),
    "P2 OUT_FMT INT32": lambda: _with(_p2(), d.VEC_CTRL_WORD, d.VF_INT32 << 12, 0x3 << 12),
    "P2 OUT_SIGNED": lambda: _with(_p2(), d.VEC_CTRL_WORD, 1 << 16, 1 << 16),
    "ATT_INIT on P2": lambda: _with(_p2(), d.VEC_CTRL_WORD, 1 << 22, 1 << 22),
    "ATT_KLIST on P1": lambda: _with(_p1(), d.VEC_CTRL_WORD, 1 << 23, 1 << 23),
    "w2 bit 24": lambda: _with(_p1(), d.VEC_CTRL_WORD, 1 << 24, 1 << 24),
    "TRANSPOSE": lambda: _with(_p2(), d.VEC_CTRL_WORD, 1 << 21, 1 << 21),
    "ROW_MASK word bits 31:16": lambda: _with(_p1(), 13, 1 << 16, 1 << 16),
    "w12 nonzero": lambda: _with(_p1(), 12, 1),
    "w14 nonzero": lambda: _with(_p1(), 14, 1),
    "w15 nonzero": lambda: _with(_p1(), 15, 1),
    "A not a multiple of 8": lambda: _p1(a=A_ADDR + 4),
    "A stride not a multiple of 8": lambda: _p1(a_stride=A_STRIDE + 4),
    "P not a multiple of 8": lambda: _p1(p=P_ADDR + 4),
    "C stride of P2 not a multiple of 8": lambda: _p2(c_stride=60),
    "KLIST B not a multiple of 8": lambda: va.att_vec(1, "att_imp", 2, 4, a=A_ADDR,
                                                      a_stride=A_STRIDE, p=P_ADDR,
                                                      b=L_ADDR + 2, klist=True),
    "KL_TOKENS": lambda: va.att_vec(1, "att_p1", 2, 4, a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR,
                                    kl=0, kl_tokens=True),
}


@pytest.mark.parametrize("name", sorted(ERRORS))
def test_descriptor_errors(name):
    model = new_model()
    before = bytes(model.spad_np)
    assert run(model, [ERRORS[name]()], clear=True) == [d.ST_DESC_ERR]
    assert model.faults.events[-1].src == d.FLT_DESC
    assert bytes(model.spad_np) == before


def test_att_ops_are_descriptor_errors_without_vector_operations():
    """The release's vector unit (``vector_ops`` off): OP 0x20..0x23 are
    descriptor errors, as the VECTOR commands' table reserves them."""
    model = nh_model.NpuModel(nh_model.ModelConfig.smallcell(mem_size=1 << 20))
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    assert run(model, [_p1(init=True)]) == [d.ST_DESC_ERR]


@pytest.mark.parametrize("op", ["att_p1", "att_p2", "att_imp"])
def test_poisoned_state_word(op):
    """One poisoned state word of a row taking part (vector unit page,
    "Attention VEC operations", Poison; the state is read before any walk):
    SPAD_DBE of client VEC, then the completion with POISON and the vector
    unit's event with the word's byte address; nothing is written and no
    token update is sent. A poisoned score word (where the walks stop is a
    matter of timing) and a write to a poisoned word are not modelled."""
    from model import nh_ecc
    from model.nh_checks import NotModelled
    rows, cols = 4, 12
    rng = np.random.default_rng(41)
    model = new_model()
    for sev in (d.FLT_SPAD_DBE, d.FLT_POISON):
        model.faults.sev[sev] = d.SEV_LOG
    si = rng.integers(-9000, 9000, (rows, cols)).astype("<i4")
    for r in range(rows):
        model.spad_write(A_ADDR + r * A_STRIDE, si[r].tobytes())
    state = struct.pack("<" + "ff" * rows, *([0.5, 2.0] * rows))
    model.spad_write(P_ADDR, state)
    model.spad_write(C_ADDR, bytes([FILL]) * (rows * A_STRIDE))
    word = (P_ADDR + 8 * 2) // 8
    model.ecc.poisoned.add(word)
    kw = dict(a=A_ADDR, a_stride=A_STRIDE, p=P_ADDR, scale=f32(1.0 / 3000).view(np.uint32))
    if op == "att_p2":
        kw.update(c=C_ADDR, c_stride=A_STRIDE)
    before = model.spad_read(0, 0x2000)
    sts = run(model, [va.att_vec(1, op, rows, cols, **kw)], clear=op == "att_imp")
    assert sts == [d.ST_POISON]
    assert [(e.src, e.info) for e in model.faults.events] == [
        (d.FLT_SPAD_DBE, nh_ecc.dbe_info(d.SC_VEC, word)), (d.FLT_POISON, 8 * word)]
    assert model.spad_read(0, 0x2000) == before
    assert not model.imp.tok.any()
    # ATT_INIT reads no state but writes it: a write to a poisoned word is
    # not modelled.
    if op == "att_p1":
        model2 = new_model()
        model2.spad_write(P_ADDR, state)
        model2.ecc.poisoned.add(word)
        with pytest.raises(NotModelled):
            run(model2, [va.att_vec(1, op, rows, cols, init=True, **kw)])
    model3 = new_model()
    model3.ecc.poisoned.add(A_ADDR // 8 + 1)
    with pytest.raises(NotModelled):
        run(model3, [va.att_vec(1, op, rows, cols, **kw)], clear=op == "att_imp")
