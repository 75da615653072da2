"""Self-tests of the model's MATMUL extensions for the attention sequencer
(attention sequencer page, "Extensions of other units"): A_GKMAJOR with
A_GSTRIDE, B_GSTRIDE, ACC_C with ACC and ACC_STRIDE (plain and C_TRANS
placement of the partials), FP_PATH for INT8 and INT32 outputs, IMP_HEAD
(the head sums and the head table update) and GROUP_SKIP (with and without
KL_HEADS), each against an independent NumPy formulation written from the
page's formulas (float32 arithmetic for the floating-point path), and every
descriptor error of these fields.

Run: python3 -m pytest -q dv/model/test_attn_mm_model.py
"""

import struct
import sys
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from model import nh_desc as d  # noqa: E402
from model import nh_model  # noqa: E402

RING_BASE = 0x10000
REC = 0x30000
KL_BASE = 0x3800
KL_SHIFT = 9
SA, SB, SC, SP, SACC = 0x0000, 0x1000, 0x1800, 0x2C00, 0x3000
FILL = 0x5A


def new_model():
    model = nh_model.NpuModel(nh_model.ModelConfig.smallcell(mem_size=1 << 20))
    model.reg_write(d.REG_KL_BASE, KL_BASE)
    model.reg_write(d.REG_KL_SHIFT, KL_SHIFT)
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    return model


def slot_addr(slot):
    return KL_BASE + (slot << KL_SHIFT)


def run(model, body, job=1, clear=False):
    view = d.Ring(RING_BASE, 64)
    model.setup_ring(0, view.base, 64)
    pre = [d.imp_clear(job, 16, 4)] if clear else []
    model.doorbell(0, view.push(model, [d.job_begin(job)] + pre + list(body)
                                + [d.job_end(job, REC)]))
    model.run()
    rec = [r for r in model.records if r.job == job]
    return rec[-1].status if rec else None


def records_int(n, b_zp, rng):
    bias = rng.integers(-2000, 2000, n)
    mult = rng.integers(1 << 28, 1 << 30, n)
    shift = rng.integers(4, 10, n)
    return bias, mult, shift, d.param_records(bias, mult, shift, b_zp)


def records_fp(n, b_zp, rng):
    bias = rng.integers(-2000, 2000, n)
    scale = (rng.uniform(0.5, 2.0, n) * 2.0**-8).astype(np.float32)
    raw = b"".join(struct.pack("<ifBB6x", int(bias[i]), float(scale[i]), 0, int(b_zp[i]) & 0xFF)
                   for i in range(n))
    return bias, scale, raw


def wrap32(x):
    return ((np.asarray(x, dtype=np.int64) + (1 << 31)) % (1 << 32)) - (1 << 31)


def gkmajor_case(rng, m, n, gk, a_gstride, a_stride, b_stride):
    """A K-major grouped A image and a B image of groups ``B_stride`` apart,
    with their element arrays a[m, n, j] and b[n, j]."""
    a = rng.integers(-128, 128, (m, n, gk))
    a_img = np.zeros(max(a_gstride * n + a_stride * gk, 8), dtype=np.uint8)
    for j in range(gk):
        for g in range(n):
            base = j * a_stride + g * a_gstride
            a_img[base:base + m] = a[:, g, j] & 0xFF
    b = rng.integers(0, 256, (n, gk))
    b_img = np.zeros(b_stride * n, dtype=np.uint8)
    for g in range(n):
        b_img[g * b_stride:g * b_stride + gk] = b[g]
    return a, a_img, b, b_img


def read_i32(model, addr, count):
    return np.frombuffer(model.spad_read(addr, 4 * count), "<i4").astype(np.int64)


@pytest.mark.parametrize("seed, c_trans, with_acc", [(1, True, True), (2, False, True),
                                                     (3, True, False)])
def test_gkmajor_gstride_acc_c_int32(seed, c_trans, with_acc):
    """PV-shaped MATMUL: A_GKMAJOR, B_GSTRIDE, INT32 out, ACC_C partials."""
    rng = np.random.default_rng(seed)
    m, n, gk = 16, 3, 5
    a_gstride, a_stride, b_stride = 16, 48, 8
    a, a_img, b, b_img = gkmajor_case(rng, m, n, gk, a_gstride, a_stride, b_stride)
    a_zp = int(rng.integers(-5, 5))
    zb = np.zeros(n, dtype=np.int64)
    _, _, _, recs = records_int(n, zb, rng)
    acc_stride = 4 * m if c_trans else 8 * n
    part = rng.integers(-(1 << 31), 1 << 31, (m, n))
    part_img = np.zeros(acc_stride * (n if c_trans else m), dtype=np.uint8)
    for mm in range(m):
        for nn in range(n):
            off = nn * acc_stride + 4 * mm if c_trans else mm * acc_stride + 4 * nn
            part_img[off:off + 4] = np.frombuffer(struct.pack("<i", int(part[mm, nn])), np.uint8)
    model = new_model()
    model.spad_write(SA, a_img.tobytes())
    model.spad_write(SB, b_img.tobytes())
    model.spad_write(SP, recs)
    model.spad_write(SACC, part_img.tobytes())
    c_stride = 4 * m if c_trans else 8 * n
    model.spad_write(SC, bytes([FILL]) * (c_stride * (n if c_trans else m)))
    desc = d.matmul(1, SA, SB, SC, SP, m, n, n * gk, a_stride, b_stride, c_stride,
                    a_signed=True, b_signed=False, a_zp=a_zp & 0xFF, out_fmt="int32",
                    bias=False, grouped=True, group_k=gk, c_trans=c_trans, a_gkmajor=True,
                    a_gstride=a_gstride, b_gstride=True,
                    acc=SACC if with_acc else None, acc_stride=acc_stride if with_acc else 0)
    assert run(model, [desc]) == d.ST_OK
    ref = np.einsum("mnj,nj->mn", a - a_zp, b)
    if with_acc:
        ref = ref + part
    ref = wrap32(ref)
    got = np.zeros((m, n), dtype=np.int64)
    for nn in range(n):
        for mm in range(m):
            off = nn * c_stride + 4 * mm if c_trans else mm * c_stride + 4 * nn
            got[mm, nn] = read_i32(model, SC + off, 1)[0]
    assert np.array_equal(got, ref)


@pytest.mark.parametrize("out_fmt", ["int8", "int32"])
def test_fp_path_int_outputs_and_imp_head(out_fmt):
    """FP_PATH: v = fl(fl(wrap32(acc + bias)) * scale), INT32 int32(v), INT8
    int32(v) + OUT_ZP saturated; IMP_HEAD: sum of |v| over the rows in
    ascending order from +0 into s_h[n]; GROUP_SKIP and KL_HEADS columns
    skipped (not written, no head update)."""
    rng = np.random.default_rng(11 if out_fmt == "int8" else 12)
    m, n, gk = 6, 4, 8
    a = rng.integers(-128, 128, (m, n * gk))
    bvec = rng.integers(-128, 128, n * gk)
    zb = rng.integers(-10, 10, n)
    bias, scale, recs = records_fp(n, zb, rng)
    out_zp = 3
    size = 1 if out_fmt == "int8" else 4
    c_stride = 8 * ((n * size + 7) // 8)
    model = new_model()
    model.spad_write(SA, (a & 0xFF).astype(np.uint8).tobytes())
    model.spad_write(SB, (bvec & 0xFF).astype(np.uint8).tobytes())
    model.spad_write(SP, recs)
    model.spad_write(SC, bytes([FILL]) * (m * c_stride))
    model.spad_write(slot_addr(0), d.keep_slot([0], head_mask=0b1101))
    head0 = [0x3F800000, 0x40000000, 0x40400000, 0x40800000]
    desc = d.matmul(1, SA, SB, SC, SP, m, n, n * gk, n * gk, 0, c_stride, a_signed=True,
                    b_signed=True, out_fmt=out_fmt, out_zp=out_zp, bias=True, grouped=True,
                    group_k=gk, fp_path=True, imp_head=True, group_skip=0b0001, kl=0,
                    kl_heads=True)
    view = d.Ring(RING_BASE, 64)
    model.setup_ring(0, view.base, 64)
    model.spad_write(0x3400, struct.pack("<4I", *head0))
    body = [d.job_begin(1), d.imp_clear(1, 16, 4), desc, d.job_end(1, REC)]
    model.doorbell(0, view.push(model, body))
    model.run()
    assert model.records[-1].status == d.ST_OK
    acc = np.einsum("mnj,nj->mn", a.reshape(m, n, gk), bvec.reshape(n, gk) - zb[:, None])
    f = wrap32(acc + bias[None, :]).astype(np.float32)
    v = (f * scale[None, :]).astype(np.float32)
    if out_fmt == "int32":
        ref = np.rint(v.astype(np.float64)).astype(np.int64)
        got = np.frombuffer(model.spad_read(SC, m * c_stride), "<i4").reshape(m, -1)[:, :n]
    else:
        ref = np.clip(np.rint(v.astype(np.float64)).astype(np.int64) + out_zp, -128, 127)
        got = np.frombuffer(model.spad_read(SC, m * c_stride), np.int8).reshape(m, -1)[:, :n]
    kept = [2, 3]  # head 0 by GROUP_SKIP, head 1 by HEAD_MASK
    assert np.array_equal(got[:, kept], ref[:, kept])
    raw = np.frombuffer(model.spad_read(SC, m * c_stride), np.uint8).reshape(m, c_stride)
    assert np.all(raw[:, 0:2 * size] == FILL)
    sums = {}
    for c in kept:
        acc_f = np.float32(0.0)
        for r in range(m):
            acc_f = np.float32(acc_f + np.float32(abs(v[r, c])))
        sums[c] = int(np.array([acc_f], np.float32).view(np.uint32)[0])
    assert model.imp_head_last == sums
    for c in range(n):
        expect = sums[c] if c in kept else 0
        assert int(model.imp.head[c]) == expect


def test_acc_c_chained_chunks_equal_one_matmul():
    """Two chunks of the K range, the second with ACC_C reading the first's
    INT32 partials, equal the single grouped MATMUL over the whole range."""
    rng = np.random.default_rng(21)
    m, n, gk = 8, 2, 16
    a_gstride, a_stride, b_stride = 8, 16, 16
    a, a_img, b, b_img = gkmajor_case(rng, m, n, gk, a_gstride, a_stride, b_stride)
    zb = np.zeros(n, dtype=np.int64)
    _, _, _, recs = records_int(n, zb, rng)
    model = new_model()
    model.spad_write(SA, a_img.tobytes())
    model.spad_write(SB, b_img.tobytes())
    model.spad_write(SP, recs)
    half = gk // 2
    common = dict(a_signed=True, b_signed=False, out_fmt="int32", bias=False, grouped=True,
                  c_trans=True, a_gkmajor=True, a_gstride=a_gstride, b_gstride=True)
    first = d.matmul(1, SA, SB, SC, SP, m, n, n * half, a_stride, b_stride, 4 * m,
                     group_k=half, **common)
    second = d.matmul(1, SA + half * a_stride, SB + half, SC, SP, m, n, n * (gk - half),
                      a_stride, b_stride, 4 * m, group_k=gk - half, acc=SC,
                      acc_stride=4 * m, **common)
    assert run(model, [first, second]) == d.ST_OK
    got = read_i32(model, SC, m * n).reshape(n, m).T
    assert np.array_equal(got, wrap32(np.einsum("mnj,nj->mn", a, b)))


MM = dict(a=SA, b=SB, c=SC, p=SP, m=4, n=2, k=8, a_stride=8, b_stride=8, c_stride=8)
G = dict(grouped=True, group_k=4)
ERRORS = {
    "A_GKMAJOR without GROUPED": dict(a_gkmajor=True),
    "B_GSTRIDE without GROUPED": dict(b_gstride=True),
    "ACC_C without GROUPED": dict(acc=SACC, acc_stride=8),
    "IMP_HEAD without GROUPED, w14 bit 8": dict(imp_head=True, fp_path=True, w14=1 << 8),
    "IMP_HEAD without GROUPED, w14 bit 31": dict(imp_head=True, fp_path=True, w14=1 << 31),
    "IMP_HEAD without GROUPED with HM_N": dict(imp_head=True, fp_path=True, hm_n=True, head_n=4,
                                               kl=0, kl_heads=True),
    "IMP_HEAD without GROUPED with HM_K": dict(imp_head=True, fp_path=True, hm_k=True, head_k=8,
                                               kl=0, kl_heads=True),
    "IMP_HEAD without GROUPED with INT4": dict(imp_head=True, fp_path=True, in_fmt=d.FMT_INT4),
    "A_GSTRIDE without A_GKMAJOR": dict(G, a_gstride=8),
    "A_GKMAJOR with A_PLANE": dict(G, a_gkmajor=True, a_plane=1),
    "ACC not a multiple of 8": dict(G, acc=SACC + 4, acc_stride=8),
    "ACC_STRIDE not a multiple of 8": dict(G, acc=SACC, acc_stride=12),
    "reserved mode bit 9": dict(G, mode_rsvd=0x1),
    "reserved mode bit 15": dict(G, mode_rsvd=0x40),
}


@pytest.mark.parametrize("name", sorted(ERRORS))
def test_extension_descriptor_errors(name):
    model = new_model()
    model.spad_write(SC, bytes([FILL]) * 64)
    kw = dict(MM, **ERRORS[name])
    w14 = kw.pop("w14", None)
    desc = d.matmul(1, **kw)
    if w14 is not None:
        words = d.words_of(desc)
        words[14] = w14
        desc = d.raw(words)
    assert run(model, [desc]) == d.ST_DESC_ERR
    assert model.faults.events[-1].src == d.FLT_DESC
    assert model.spad_read(SC, 64) == bytes([FILL]) * 64


def test_extension_legal_forms():
    """FP_PATH alone is legal without GROUPED; GROUP_SKIP sits in w14 only
    with GROUPED (without it, w14 is HEAD_N and HEAD_K, or IMP_HIDX with
    IMP_HEAD); IMP_HEAD without GROUPED with any IMP_HIDX, INT8 or BF16."""
    model = new_model()
    legal = [dict(fp_path=True), dict(G, a_gkmajor=True, a_gstride=16),
             dict(G, b_gstride=True), dict(G, acc=SACC, acc_stride=8),
             dict(G, group_skip=1), dict(G, fp_path=True, imp_head=True, out_fmt="bf16"),
             dict(fp_path=True, imp_head=True), dict(fp_path=True, imp_head=True, imp_hidx=3),
             dict(imp_head=True, in_fmt=d.FMT_BF16, a_signed=False, b_signed=False,
                  out_fmt="bf16", imp_hidx=0xFF)]
    for kw in legal:
        assert run(model, [d.matmul(1, **dict(MM, **kw))], clear=True) == d.ST_OK, kw


def test_fields_sit_where_the_page_puts_them():
    mm = d.matmul(1, 0, 0, 0, 0, 4, 2, 8, 8, 8, 8, grouped=True, group_k=4, a_gkmajor=True,
                  a_gstride=0x40, b_gstride=True, acc=0x1230, acc_stride=0x88, fp_path=True,
                  imp_head=True, group_skip=0x5)
    words = d.words_of(mm)
    assert words[13] == 1 | (0x1F << 4) | (4 << 16)
    assert words[14] == 0x5 | (0x40 << 16)
    assert words[15] == 0x1230 and words[3] >> 16 == 0x88
    one = d.words_of(d.matmul(1, 0, 0, 0, 0, 4, 2, 8, 8, 8, 8, fp_path=True, imp_head=True,
                              imp_hidx=0xA5))
    assert one[13] == (1 << 7) | (1 << 8) and one[14] == 0xA5


@pytest.mark.parametrize("seed, m, n, k, hidx", [(31, 6, 6, 8, 2), (32, 9, 4, 16, 0),
                                                 (33, 3, 10, 8, 4)])
def test_imp_head_one_head(seed, m, n, k, hidx):
    """IMP_HEAD without GROUPED: per column the sum of |v| over the rows in
    ascending order from +0, then every column's sum, columns ascending,
    added to head IMP_HIDX (``s_h = fl(s_h + sum_n)``); an IMP_HIDX at or
    above MAX_HEADS (4 in the smallcell) updates nothing; the outputs are
    those of the plain MATMUL on the floating-point path."""
    rng = np.random.default_rng(seed)
    a = rng.integers(0, 256, (m, k))
    b = rng.integers(-128, 128, (k, n))
    zb = rng.integers(-10, 10, n)
    bias, scale, recs = records_fp(n, zb, rng)
    scale[0] = -scale[0]
    recs = b"".join(struct.pack("<ifBB6x", int(bias[i]), float(scale[i]), 0, int(zb[i]) & 0xFF)
                    for i in range(n))
    b_stride = 8 * ((n + 7) // 8)
    c_stride = 8 * ((2 * n + 7) // 8)
    model = new_model()
    model.spad_write(SA, a.astype(np.uint8).tobytes())
    model.spad_write(SB, np.pad((b & 0xFF).astype(np.uint8), ((0, 0), (0, b_stride - n)))
                     .tobytes())
    model.spad_write(SP, recs)
    head0 = np.array([1.5, 0.25, 3.0, 0.0], dtype=np.float32)
    model.imp.head[:4] = head0.view(np.uint32)
    desc = d.matmul(1, SA, SB, SC, SP, m, n, k, k, b_stride, c_stride, a_signed=False,
                    b_signed=True, b_kmajor=True, out_fmt="bf16", bias=True, fp_path=True,
                    imp_head=True, imp_hidx=hidx)
    assert run(model, [desc]) == d.ST_OK
    acc = a.astype(np.int64) @ (b - zb[None, :])
    v = (wrap32(acc + bias[None, :]).astype(np.float32) * scale[None, :]).astype(np.float32)
    sums = []
    for c in range(n):
        acc_f = np.float32(0.0)
        for r in range(m):
            acc_f = np.float32(acc_f + np.float32(abs(v[r, c])))
        sums.append(acc_f)
    want = head0.copy()
    if hidx < 4:
        for x in sums:
            want[hidx] = np.float32(want[hidx] + x)
        assert model.imp_head_last == [(hidx, int(np.array([x], np.float32).view(np.uint32)[0]))
                                       for x in sums]
    else:
        assert model.imp_head_last == []
    assert np.array_equal(model.imp.head[:4], want.view(np.uint32))
    assert not model.imp.tok.any()
