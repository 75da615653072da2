"""Self-tests of MANY with KV_STREAM (streamed keys and values) in the ATTN
reference model (``nh_attn_model``) against the attention sequencer page,
section "Streamed keys and values (KV_STREAM)": the descriptor bit (word 2
bit 12) and its descriptor errors (without MANY, with NIBBLE, with IMP_EN;
bits 7 and 13 still reserved), the streamed work area of the page's table
and its figures, the bound with that area in place of the MANY one (a
command the resident form refuses for size runs streamed), the results of
the streamed form equal to the resident form's, the traffic rows of the
page's formula, and a failing chunk fetch (the pair that reads it and the
later ones write no O row, the earlier pairs theirs).

Run: python3 -m pytest -q dv/model/test_attn_stream_model.py
"""

import dataclasses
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
from test_attn_model import (KL_BASE, KMEM, OADDR, SENT, VMEM, WORK, default_scale,  # noqa: E402
                             desc, load, new_model, operands, params, run)

SMALL = nh_model.ModelConfig.smallcell(mem_size=1 << 20)
MACRO = nh_model.ModelConfig.macrocell(mem_size=1 << 20)


def stream_f(dim, h=4):
    return dict(many=True, kv_stream=True, h=h, dim=dim, nibble=False, imp=False)


def test_descriptor_bit():
    """KV_STREAM is word 2 bit 12; the encoder sets it and the decoder reads
    it; bits 7 and 13 stay reserved."""
    w = d.words_of(desc(2, 16, 20, nq=4, many=True, kv_stream=True))
    assert w[d.ATTN_FLAGS_WORD] >> 12 & 1
    f = am.decode(w)
    assert f["kv_stream"] and not f["rsvd"]
    for bit in (7, 13, 31):
        w2 = list(w)
        w2[d.ATTN_FLAGS_WORD] |= 1 << bit
        assert am.decode(w2)["rsvd"], bit
    assert not am.decode(d.words_of(desc(2, 16, 20, nq=4, many=True)))["kv_stream"]


@pytest.mark.parametrize("cfg, dim, want", [(MACRO, 64, 33536), (SMALL, 64, 3904),
                                            (MACRO, 128, 49920), (SMALL, 128, 6976)])
def test_stream_work_area_figures(cfg, dim, want):
    """The page's figures of ``W_s``; the size does not depend on H, T' or
    NQ (written again here from the region table)."""
    rc, qb = max(cfg.array_rows, 8), cfg.array_rows
    sizes = [2 * rc * (dim + 8), 2 * rc * dim, 4 * qb * 3 * rc, 8 * qb, qb * 3 * rc, 32 * qb,
             4 * qb * dim]
    off = 0
    for size in sizes:
        off = -(-off // 64) * 64 + size
    assert off == want
    for h in (1, cfg.max_heads):
        for t in (1, 37, cfg.max_tokens):
            assert am.work_bytes(stream_f(dim, h), cfg, t) == want
    names = [n for n, _, _ in am.work_regions(stream_f(dim), cfg, 100)]
    assert names == ["k", "v", "score", "state", "p", "records", "o_partial"]


def test_max_tokens_fit():
    """T' = MAX_TOKENS, H = MAX_HEADS, D = 64 fits both scratchpads with Q
    and O of one block (rule of the streamed form): ``W_s`` plus a block of
    Q rows and of BF16 O rows and the parameter record."""
    for cfg in (SMALL, MACRO):
        e = cfg.max_heads * 64
        need = am.work_bytes(stream_f(64, cfg.max_heads), cfg, cfg.max_tokens)
        need += cfg.array_rows * e * 3 + 16
        assert need <= cfg.spad_bytes, cfg.name


def stream_model():
    model = new_model()
    model.cfg = dataclasses.replace(model.cfg, attn_many=True)
    return model


@pytest.mark.parametrize("name", ["without_many", "with_nibble", "with_imp", "bit13",
                                  "work_outside", "work_at_end"])
def test_stream_descriptor_errors(name):
    h, dim, t = 2, 16, 30
    qv, k, v = operands(73, 4, h, dim, t)
    p = params(default_scale(dim))
    model = stream_model()
    load(model, qv, k, v, p, nibble=name == "with_nibble")
    w_s = am.work_bytes(stream_f(dim, h), model.cfg, t)
    body = []
    if name == "without_many":
        w = desc(h, dim, t, kv_stream=True)
    elif name == "with_nibble":
        w = desc(h, dim, t, nq=4, many=True, kv_stream=True, nibble=True)
    elif name == "with_imp":
        body = [d.imp_clear(1, t, h)]
        w = desc(h, dim, t, nq=4, many=True, kv_stream=True, imp=True)
    elif name == "bit13":
        words = d.words_of(desc(h, dim, t, nq=4, many=True, kv_stream=True))
        words[d.ATTN_FLAGS_WORD] |= 1 << 13
        w = d.raw(words)
    elif name == "work_outside":
        w = desc(h, dim, t, nq=4, many=True, kv_stream=True,
                 work=model.cfg.spad_bytes - w_s + 64)
    else:
        w = desc(h, dim, t, nq=4, many=True, kv_stream=True,
                 work=model.cfg.spad_bytes - -(-w_s // 64) * 64)
    want = d.ST_OK if name == "work_at_end" else d.ST_DESC_ERR
    assert run(model, body + [w]) == [want]
    written = model.spad_read(OADDR, 4) != bytes([SENT]) * 4
    assert written == (want == d.ST_OK)


def operands_at(model, seed, nq, h, dim, t):
    qv, k, v = operands(seed, nq, h, dim, t)
    p = params(default_scale(dim), q_zp=2, k_zp=-1, v_zp=3, out_zp=-5)
    load(model, qv, k, v, p)
    return qv, k, v, p


@pytest.mark.parametrize("kw", [
    dict(nq=9, causal=True, q_pos0=3),
    dict(nq=6, causal=False, q_pos0=0, out_fmt="bf16"),
    dict(nq=5, causal=True, q_pos0=10, keep=True, heads=0b101),
    dict(nq=1, causal=True, q_pos0=0),
])
def test_stream_equals_resident(kw):
    """The same command with and without KV_STREAM: the same status, O
    bytes (every query row, pruned heads untouched) and fault events."""
    kw = dict(kw)
    keep, heads = kw.pop("keep", False), kw.pop("heads", None)
    h, dim, t = 3, 16, 36
    outs = []
    for stream in (False, True):
        model = stream_model()
        operands_at(model, 83, kw["nq"], h, dim, t)
        hdr = {}
        if keep or heads is not None:
            tokens = list(range(0, t, 2)) if keep else []
            model.spad_write(KL_BASE, d.keep_slot(tokens, head_mask=heads or 0))
            hdr = dict(kl=0, kl_tokens=keep, kl_heads=heads is not None)
        sts = run(model, [desc(h, dim, t, many=True, kv_stream=stream, **kw, **hdr)])
        assert sts == [d.ST_OK]
        size = 2 if kw.get("out_fmt") == "bf16" else 1
        outs.append((model.spad_read(OADDR, kw["nq"] * h * dim * size),
                     [(e.src, e.info) for e in model.faults.events]))
    assert outs[0] == outs[1]


def test_stream_beyond_resident_bound():
    """T' = 200 of 2 heads of dimension 16: the resident MANY work area does
    not fit the smallcell's scratchpad from WORK (DESC_ERR), the streamed
    one does, and its O matches ``compute_many``."""
    h, dim, t, nq, q_pos0 = 2, 16, 200, 6, 150
    model = stream_model()
    assert WORK + am.work_bytes(dict(stream_f(dim, h), kv_stream=False), model.cfg, t) \
        > model.cfg.spad_bytes
    qv, k, v, p = operands_at(model, 93, nq, h, dim, t)
    assert run(model, [desc(h, dim, t, nq=nq, many=True, causal=True, q_pos0=q_pos0)]) == \
        [d.ST_DESC_ERR]
    sts = run(model, [desc(h, dim, t, nq=nq, many=True, causal=True, q_pos0=q_pos0,
                           kv_stream=True)])
    assert sts == [d.ST_OK]
    res = am.compute_many(am_table(), p, qv, v, np.arange(t), [0, 1], model.cfg, causal=True,
                          q_pos0=q_pos0, k=k)
    out = am.store_bytes(res.o, d.OUT_INT8, True, p.out_zp)
    got = np.frombuffer(model.spad_read(OADDR, nq * h * dim), np.uint8).reshape(nq, h, dim)
    assert np.array_equal(got.transpose(1, 0, 2), out)


def am_table():
    from test_attn_model import TABLE
    return TABLE


def test_traffic_rows():
    """Per pair (b, h): the n_b rows of D bytes of head h at K + token *
    K_TSTRIDE + h*D and of V likewise (KL_TOKENS: the list entries), so
    K's rows twice and V's once make 2*D*H'*S and D*H'*S bytes, S the sum
    of n_b over the blocks."""
    cfg = SMALL
    h, dim, t, nq, q_pos0 = 4, 16, 60, 10, 10
    tokens = np.arange(0, t, 2)
    f = am.decode(d.words_of(desc(h, dim, t, nq=nq, q_pos0=q_pos0, many=True, causal=True,
                                  kv_stream=True, k_tstride=h * dim + 8)))
    heads = np.array([1, 3])
    rows = am.stream_fetch_rows(f, cfg, tokens, heads)
    blocks = am.many_blocks(nq, tokens.size, q_pos0, True, cfg.array_rows)
    assert [p for p, _ in rows] == [(b, q0, qbb, nb, i, int(heads[i]))
                                    for b, (q0, qbb, nb) in enumerate(blocks)
                                    for i in range(2)]
    s = sum(nb for _, _, nb in blocks)
    assert s == 14 + 18 + 20  # n_b = min(T', Q_POS0 + q0 + QB_b)
    k_bytes = 2 * sum(n for _, r in rows for _, n in r["k"])
    v_bytes = sum(n for _, r in rows for _, n in r["v"])
    # The rows themselves.
    (b, q0, qbb, nb, i, hh), r = rows[3]
    assert r["k"] == [(KMEM + int(tok) * (h * dim + 8) + hh * dim, dim) for tok in tokens[:nb]]
    assert r["v"] == [(VMEM + int(tok) * h * dim + hh * dim, dim) for tok in tokens[:nb]]
    assert k_bytes == 2 * dim * heads.size * s and v_bytes == dim * heads.size * s


def test_fetch_error_of_a_middle_pair():
    """SLVERR on one V row read first by the third pair: the command fails
    with SLVERR and the DMA's event (the burst's AxADDR); the first two
    pairs' O rows are written, those of the third and later pairs are not.
    An error on a row no pair reads (after every block's n_b, or of a
    pruned head) is never seen."""
    h, dim, t, nq, q_pos0 = 2, 16, 40, 12, 0
    cfg_small = stream_model().cfg
    qb = cfg_small.array_rows
    for tensor in ("k", "v"):
        model = stream_model()
        qv, k, v, p = operands_at(model, 97, nq, h, dim, t)
        # Causal from Q_POS0 0: n_b = 4, 8, 12; position 6 is first read by
        # block 1, whose pairs are (1, head 0) and (1, head 1): head 1 is
        # the walk's fourth pair.
        base = KMEM if tensor == "k" else VMEM
        bad = base + 6 * h * dim + 1 * dim
        model.axi_error(bad, bad + dim, "slverr", "read")
        sts = run(model, [desc(h, dim, t, nq=nq, many=True, causal=True, q_pos0=q_pos0,
                               kv_stream=True)])
        assert sts == [d.ST_AXI_SLVERR], tensor
        ev = model.faults.events
        beat = model.cfg.beat_bytes
        assert [(e.src, e.info) for e in ev] == [(d.FLT_DMA_RD, bad - bad % beat)]
        res = am.compute_many(am_table(), p, qv, v, np.arange(t), [0, 1], model.cfg,
                              causal=True, q_pos0=q_pos0, k=k)
        out = am.store_bytes(res.o, d.OUT_INT8, True, p.out_zp)
        got = np.frombuffer(model.spad_read(OADDR, nq * h * dim), np.uint8).reshape(nq, h, dim)
        # Pairs 0, 1 (block 0) and 2 (block 1, head 0) are written.
        assert np.array_equal(got[0:qb, 0], out[0, 0:qb])
        assert np.array_equal(got[0:qb, 1], out[1, 0:qb])
        assert np.array_equal(got[qb:2 * qb, 0], out[0, qb:2 * qb])
        assert np.all(got[qb:2 * qb, 1] == SENT) and np.all(got[2 * qb:, :] == SENT)
    # Never read: position 20 (after n_b = 12 of the last block), and a
    # pruned head's row.
    for bad, hdr in ((VMEM + 20 * h * dim, {}),
                     (KMEM + 2 * h * dim + 1 * dim, dict(kl=0, kl_heads=True))):
        model = stream_model()
        operands_at(model, 97, nq, h, dim, t)
        model.spad_write(KL_BASE, d.keep_slot([], head_mask=0b01))
        model.axi_error(bad, bad + dim, "slverr", "read")
        assert run(model, [desc(h, dim, t, nq=nq, many=True, causal=True, q_pos0=q_pos0,
                                kv_stream=True, **hdr)]) == [d.ST_OK]
