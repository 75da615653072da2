"""Composition self-test of the attention sub-operations: the sub-commands
of the attention sequencer page's single-query sequence ("Single query
(decode)"), run one after another by the model's own DMA (gather window),
MATMUL (grouped, C_TRANS, A_GKMAJOR, B_GSTRIDE, ACC_C, FP_PATH, IMP_HEAD,
GROUP_SKIP) and VEC (ATT_P1, ATT_P2, ATT_IMP) semantics, give exactly the
memory image and importance tables of the model's ATTN (``nh_attn_model``)
on the same inputs: the output rows of every head (pruned heads' rows
untouched) and the token and head tables, bit for bit. Cases: INT8 keys
dense over several chunks, a keep list with a head mask (pruned form,
gather window), BF16 output with IMP_EN, an empty keep list (``T' = 0``:
the zero P words and one PV of ``n_c = 1``); the layer count is the
sequencer's (``imp_layer_done``), so only the ATTN run counts the layer.

Run: python3 -m pytest -q dv/model/test_attn_compose_model.py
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
from model import nh_attn_subcmds as sub  # noqa: E402
from model import nh_desc as d  # noqa: E402
from model import nh_model  # noqa: E402

RING = 0x10000
REC = 0x30000
KMEM, KLOMEM, VMEM = 0x40000, 0x50000, 0x60000
QADDR, OADDR, PADDR, WORK = 0x0000, 0x0100, 0x0300, 0x0400
KL_BASE, KL_SHIFT = 0x3800, 9
SENT = 0xA5
MAX_ROUNDS = 4


def image_words():
    return [int(line, 16) for line in (ROOT / "sw" / "ftab" / "nh_ftab_image.hex").read_text(
        encoding="ascii").splitlines() if line and not line.startswith("#")]


def new_model():
    cfg = dataclasses.replace(nh_model.ModelConfig.smallcell(mem_size=1 << 20), attn_engine=True,
                              vector_ops=True)
    model = nh_model.NpuModel(cfg)
    model.ftab.words[:] = np.array(image_words(), dtype=np.uint64)
    model.ftab.loaded = [True] * d.FTAB_REGIONS
    model.reg_write(d.REG_KL_BASE, KL_BASE)
    model.reg_write(d.REG_KL_SHIFT, KL_SHIFT)
    return model


def bits(x):
    return struct.unpack("<I", struct.pack("<f", x))[0]


class Case:
    """Operands of one ATTN, loaded identically into any number of models."""

    def __init__(self, seed, h, dim, t, tokens=None, head_mask=None, nibble=False,
                 out_fmt="int8", imp=False, l_thr=None):
        rng = np.random.default_rng(seed)
        self.h, self.dim, self.t = h, dim, t
        self.qv = rng.integers(-128, 128, (1, h, dim))
        self.k = rng.integers(-128, 128, (t, h, dim))
        self.v = rng.integers(-128, 128, (t, h, dim))
        self.tokens, self.head_mask = tokens, head_mask
        self.nibble, self.out_fmt, self.imp = nibble, out_fmt, imp
        self.k_ts = h * dim + 16
        self.v_ts = h * dim + 8
        scale = float(np.float32(1.0 / (np.sqrt(dim) * 2000.0)))
        self.params = am.AttnParams(bits(scale), bits(l_thr) if l_thr else 0x7F800000,
                                    bits(1.0 / 255), 2, 0 if nibble else -3, 1, 4)

    def load(self, model):
        p = self.params
        model.spad_write(QADDR, self.qv.astype(np.int8).tobytes())
        model.spad_write(OADDR, bytes([SENT]) * 0x200)
        if self.nibble:
            hi, lo = am.pack_planes(self.k)
            for t in range(self.t):
                model.write(KMEM + t * self.k_ts, hi[t].tobytes())
                model.write(KLOMEM + t * self.k_ts, lo[t].tobytes())
        else:
            for t in range(self.t):
                model.write(KMEM + t * self.k_ts, self.k[t].astype(np.int8).tobytes())
        for t in range(self.t):
            model.write(VMEM + t * self.v_ts, self.v[t].astype(np.int8).tobytes())
        model.spad_write(PADDR, struct.pack("<III", p.scale, p.l_thr, p.out_scale)
                         + bytes([x & 0xFF for x in (p.q_zp, p.k_zp, p.v_zp, p.out_zp)]))
        if self.tokens is not None or self.head_mask is not None:
            toks = self.tokens if self.tokens is not None else []
            model.spad_write(KL_BASE + (1 << KL_SHIFT),
                             d.keep_slot(toks, head_mask=self.head_mask or 0))

    def desc(self):
        kw = {}
        if self.tokens is not None or self.head_mask is not None:
            kw = dict(kl=1, kl_tokens=self.tokens is not None,
                      kl_heads=self.head_mask is not None)
        if self.nibble:
            kw["k_lo"] = KLOMEM
        size = 2 if self.out_fmt == "bf16" else 1
        return d.attn(1, self.h, self.dim, self.t, q=QADDR, o=OADDR,
                      o_stride=8 * (-(-self.h * self.dim * size // 8)), k=KMEM, v=VMEM,
                      work=WORK, param=PADDR, k_tstride=self.k_ts, v_tstride=self.v_ts,
                      out_fmt=self.out_fmt, nibble=self.nibble, imp=self.imp, k_chan=0,
                      v_chan=1, **kw)


def run_job(model, body):
    view = d.Ring(RING, 64)
    model.setup_ring(0, RING, 64)
    first = len(model.log)
    model.doorbell(0, view.push(model, [d.job_begin(1)] + body + [d.job_end(1, REC)]))
    model.run()
    return model.log[first:]


def run_attn(case):
    model = new_model()
    case.load(model)
    pre = [d.imp_clear(1, case.t, case.h)] if case.imp else []
    log = run_job(model, pre + [case.desc()])
    assert [e.status for e in log if e.op == "ATTN"] == [d.ST_OK]
    return model


def run_subcommands(case):
    """The page's sequence on a second model: phase one up to FLAG, then the
    rest given the flags the model's ATT_FLAG returned."""
    model = new_model()
    case.load(model)
    f = am.decode(d.words_of(case.desc()))
    slot = KL_BASE + (1 << KL_SHIFT)
    count = len(case.tokens) if case.tokens is not None else 0
    plan = sub.plan(f, case.params, model.cfg, slot, count, case.head_mask or 0)
    for addr, data in plan.records:
        model.spad_write(addr, data)
    pre = [d.imp_clear(1, case.t, case.h)] if case.imp else []
    # One job for the whole sequence: the flags are read between two
    # doorbells of the same ring, as the sequencer reads att_flag.
    view = d.Ring(RING, 128)
    model.setup_ring(0, RING, 128)
    model.doorbell(0, view.push(model, [d.job_begin(1)] + pre + plan.before_flags))
    model.run()
    flags = model.att_flags if case.nibble else 0
    rest = sub.after_flags(plan, flags) + [d.job_end(1, REC)]
    model.doorbell(0, view.push(model, rest))
    model.run()
    statuses = [e.status for e in model.log if e.op in ("DMA", "MATMUL", "VEC")]
    assert statuses and all(s == d.ST_OK for s in statuses), statuses
    return model, plan, flags


def compare(case, a, b):
    size = 2 if case.out_fmt == "bf16" else 1
    row = case.h * case.dim * size
    got_a = np.frombuffer(a.spad_read(OADDR, row), np.uint8)
    got_b = np.frombuffer(b.spad_read(OADDR, row), np.uint8)
    assert np.array_equal(got_a, got_b), np.flatnonzero(got_a != got_b)[:8]
    assert not np.all(got_a == SENT)
    # The whole scratchpad outside the work area (whose contents after the
    # command are not specified) and the memory above the rings and records
    # (the operands: neither run writes there) are equal.
    f = am.decode(d.words_of(case.desc()))
    kept = len(case.tokens) if case.tokens is not None else case.t
    size = am.work_bytes(f, a.cfg, kept)
    outside = np.ones(a.cfg.spad_bytes, dtype=bool)
    outside[WORK:WORK + size] = False
    assert np.array_equal(a.spad_np[outside], b.spad_np[outside])
    assert not a.spad_care(WORK, WORK + size).any()
    assert np.array_equal(a.mem_np[KMEM:], b.mem_np[KMEM:])
    assert np.array_equal(a.imp.tok, b.imp.tok)
    assert np.array_equal(a.imp.head, b.imp.head)
    if case.imp:
        assert a.imp.l == b.imp.l + 1  # the ATTN counts the layer
        if case.tokens != []:
            assert np.any(a.imp.tok != 0) and np.any(a.imp.head != 0)


@pytest.mark.parametrize("name, kw", [
    ("dense INT8, three chunks", dict(seed=1, h=3, dim=16, t=20)),
    ("dense BF16 with IMP_EN, one chunk", dict(seed=2, h=2, dim=32, t=7, out_fmt="bf16",
                                               imp=True)),
    ("keep list and head mask with IMP_EN", dict(seed=3, h=4, dim=16, t=40,
                                                 tokens=[0, 3, 4, 9, 10, 11, 17, 18, 23, 30,
                                                         31, 33, 39],
                                                 head_mask=0b1011, imp=True)),
    ("head mask only, two chunks", dict(seed=4, h=3, dim=16, t=16, head_mask=0b101)),
    ("empty keep list with IMP_EN", dict(seed=7, h=2, dim=16, t=9, tokens=[], imp=True)),
])
def test_subcommands_compose_to_attn(name, kw):
    case = Case(**kw)
    a = run_attn(case)
    b, _, _ = run_subcommands(case)
    compare(case, a, b)


@pytest.mark.parametrize("name, tokens", [
    ("descends across the chunk boundary", [1, 2, 5, 7, 8, 11, 12, 14, 3, 15, 17]),
    ("repeats across the chunk boundary", [1, 2, 5, 7, 8, 11, 12, 14, 14, 15, 17]),
])
def test_keep_order_across_chunks(name, tokens):
    """A keep list that ascends inside each chunk of RC = 8 tokens but not
    from entry 7 to entry 8: the ATTN ends with DESC_ERR and writes no O
    row and no table; run as sub-commands, chunk 1's K fetch (a window with
    FIRST = 8, which compares entry 7 with entry 8) is the first to fail
    with DESC_ERR, so the two agree."""
    case = Case(seed=11, h=2, dim=16, t=20, tokens=tokens, imp=True)
    model = new_model()
    case.load(model)
    log = run_job(model, [d.imp_clear(1, case.t, case.h), case.desc()])
    assert [e.status for e in log if e.op == "ATTN"] == [d.ST_DESC_ERR]
    assert model.spad_read(OADDR, case.h * case.dim) == bytes([SENT]) * (case.h * case.dim)
    assert not np.any(model.imp.tok) and model.imp.l == 0
    sub_model = new_model()
    case.load(sub_model)
    f = am.decode(d.words_of(case.desc()))
    slot = KL_BASE + (1 << KL_SHIFT)
    plan = sub.plan(f, case.params, sub_model.cfg, slot, len(tokens), 0)
    k0, k1 = plan.before_flags[0], plan.before_flags[3]  # K(0), K(1)
    log = run_job(sub_model, [k0, k1])
    assert [e.status for e in log if e.op == "DMA"] == [d.ST_OK, d.ST_DESC_ERR]
