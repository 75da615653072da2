"""Self-tests of the reference model's INT4 weights (pytest).

The model's INT32 accumulators of MATMUL, CONV and DWCONV commands with
packed INT4 weights (Descriptors, jobs and numerics, "INT4 weights") are
checked against onnxruntime's MatMulInteger and ConvInteger on the weights
and zero points widened to int8 or uint8, and against a NumPy evaluation on
the unpacked weights. The descriptor rules of INT4 (GROUPED and A_PLANE
refused, the HM_N head width a multiple of twice the array columns, the
reserved IN_FMT codes 5..15) are checked against the status the specification gives.
"""

import struct
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import nh_desc as d  # noqa: E402
from model import nh_model, nh_onnx_ref  # noqa: E402

RING_BASE = 0x0010_0000
REC_BASE = 0x0020_0000


def _up8(value):
    return (value + 7) // 8 * 8


def _model():
    model = nh_model.NpuModel(nh_model.ModelConfig.smallcell(mem_size=4 << 20))
    # Descriptor errors at log severity: the job goes on and its record
    # carries the command's status.
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    return model


def _run(model, body, job=1):
    descs = [d.job_begin(job)] + list(body) + [d.job_end(job, REC_BASE)]
    ring = d.Ring(RING_BASE, 64)
    model.setup_ring(0, ring.base, 64)
    model.doorbell(0, ring.push(model, descs))
    model.run()
    return struct.unpack("<II", model.read(REC_BASE, 8))


def _int8(rng, shape, signed):
    if signed:
        return rng.integers(-128, 128, shape).astype(np.int8)
    return rng.integers(0, 256, shape).astype(np.uint8)


def _int4(rng, shape, signed):
    return rng.integers(-8, 8, shape) if signed else rng.integers(0, 16, shape)


def _widen(w, signed):
    """INT4 values as the int8 or uint8 tensor onnxruntime takes."""
    return np.asarray(w).astype(np.int8 if signed else np.uint8)


def _records(rng, n, b_zp):
    """Parameter records with bias 0 and the 4-bit zero points in bits 3:0 of
    byte 9; bits 7:4 random (the specification says they are ignored)."""
    recs = bytearray(d.param_records(0, 0, 0, [0] * n))
    for ch in range(n):
        recs[16 * ch + 9] = (int(b_zp[ch]) & 15) | (int(rng.integers(0, 16)) << 4)
    return bytes(recs)


def _store_rows(model, addr, mat, stride):
    for r in range(mat.shape[0]):
        model.spad_write(addr + r * stride, np.ascontiguousarray(mat[r]).view(np.uint8).tobytes())


def _read_i32(model, addr, stride, rows, n):
    return np.array([np.frombuffer(model.spad_read(addr + r * stride, 4 * n), "<i4")
                     for r in range(rows)]).astype(np.int64)


def _wrap(values):
    return ((np.asarray(values, dtype=np.int64) + (1 << 31)) % (1 << 32)) - (1 << 31)


def test_pack_int4_nibble_order():
    packed = d.pack_int4(np.array([[1, -2, 7], [-8, 15 - 16, 3]]), fill=0xA)
    assert packed.tolist() == [[0xE1, 0xA7], [0xF8, 0xA3]]
    with pytest.raises(ValueError):
        d.pack_int4(np.array([16]))


@pytest.mark.parametrize("seed", range(10))
def test_int4_matmul_vs_onnx_and_numpy(seed):
    rng = np.random.default_rng(0x1404 + seed)
    m, n, k = (int(x) for x in rng.integers(1, 40, 3))
    a_signed, b_signed, a_kmajor, b_kmajor = (bool(x) for x in rng.integers(0, 2, 4))
    a = _int8(rng, (m, k), a_signed)
    b = _int4(rng, (k, n), b_signed)
    a_zp = int(rng.integers(-128, 128) if a_signed else rng.integers(0, 256))
    b_zp = _int4(rng, n, b_signed)
    pn = (n + 1) // 2
    model = _model()
    a_addr, b_addr, c_addr, p_addr = 0x0000, 0x1000, 0x2000, 0x3800
    a_stride = _up8(m if a_kmajor else k)
    b_stride = _up8(pn if b_kmajor else k) + 8 * int(rng.integers(0, 2))
    c_stride = _up8(4 * n)
    _store_rows(model, a_addr, a.T.copy() if a_kmajor else a, a_stride)
    fill = int(rng.integers(0, 16))
    if b_kmajor:
        _store_rows(model, b_addr, d.pack_int4(b, fill), b_stride)  # [K][ceil(N/2)]
    else:
        _store_rows(model, b_addr, d.pack_int4(b, fill).T.copy(), b_stride)  # [ceil(N/2)][K]
    model.spad_write(p_addr, _records(rng, n, b_zp))
    desc = d.matmul(1, a_addr, b_addr, c_addr, p_addr, m, n, k, a_stride, b_stride, c_stride,
                    a_signed=a_signed, b_signed=b_signed, a_kmajor=a_kmajor, b_kmajor=b_kmajor,
                    out_fmt="int32", a_zp=a_zp, in_fmt="int4")
    assert _run(model, [desc]) == (1, d.ST_OK)
    got = _read_i32(model, c_addr, c_stride, m, n)
    ref_np = (a.astype(np.int64) - a_zp) @ (b.astype(np.int64) - b_zp[None, :])
    ref_onnx = nh_onnx_ref.matmul_integer(a, _widen(b, b_signed), a_zp, _widen(b_zp, b_signed))
    assert np.array_equal(ref_onnx.astype(np.int64), ref_np)
    assert np.array_equal(got, _wrap(ref_np))


def _conv_shape(rng):
    batch = int(rng.integers(1, 3))
    cin = int(rng.integers(1, 10))
    kh, kw = (int(x) for x in rng.integers(1, 4, 2))
    sh, sw = (int(x) for x in rng.integers(1, 3, 2))
    dh, dw = (int(x) for x in rng.integers(1, 3, 2))
    oh, ow = (int(x) for x in rng.integers(1, 5, 2))
    h = (oh - 1) * sh + (kh - 1) * dh + 1
    w = (ow - 1) * sw + (kw - 1) * dw + 1
    return batch, cin, kh, kw, sh, sw, dh, dw, oh, ow, h, w


def _store_nhwc(model, addr, x, c_pitch, row_pitch, img_stride):
    for img in range(x.shape[0]):
        for y in range(x.shape[1]):
            for xx in range(x.shape[2]):
                model.spad_write(addr + img * img_stride + y * row_pitch + xx * c_pitch,
                                 x[img, y, xx].view(np.uint8).tobytes())


@pytest.mark.parametrize("seed", range(8))
def test_int4_conv_vs_onnx(seed):
    rng = np.random.default_rng(0x2404 + seed)
    batch, cin, kh, kw, sh, sw, dh, dw, oh, ow, h, w = _conv_shape(rng)
    n = int(rng.integers(1, 12))
    a_signed, b_signed, b_kmajor = (bool(x) for x in rng.integers(0, 2, 3))
    x = _int8(rng, (batch, h, w, cin), a_signed)
    wt = _int4(rng, (n, kh, kw, cin), b_signed)
    x_zp = int(rng.integers(-128, 128) if a_signed else rng.integers(0, 256))
    w_zp = _int4(rng, n, b_signed)
    c_pitch = _up8(cin)
    row_pitch = w * c_pitch
    img_stride = h * row_pitch
    taps = kh * kw
    model = _model()
    a_addr, b_addr, c_addr, p_addr = 0x0000, 0x1800, 0x2800, 0x3C00
    _store_nhwc(model, a_addr, x, c_pitch, row_pitch, img_stride)
    pn = (n + 1) // 2
    if b_kmajor:
        # Row (ky*KW + kx)*C_PITCH + c holds the packed channels of that k.
        b_stride = _up8(pn)
        rows = np.zeros((taps * c_pitch, b_stride), dtype=np.uint8)
        packed = d.pack_int4(wt.reshape(n, taps, cin).transpose(1, 2, 0))  # [taps][cin][pn]
        for t in range(taps):
            rows[t * c_pitch:t * c_pitch + cin, :pn] = packed[t]
    else:
        # Packed channel p: row p, bytes (ky*KW + kx)*C_PITCH + c.
        b_stride = taps * c_pitch
        rows = np.zeros((pn, taps, c_pitch), dtype=np.uint8)
        rows[:, :, :cin] = d.pack_int4(wt.reshape(n, taps, cin).transpose(1, 2, 0)).transpose(
            2, 0, 1)
        rows = rows.reshape(pn, b_stride)
    _store_rows(model, b_addr, rows, b_stride)
    model.spad_write(p_addr, _records(rng, n, w_zp))
    c_stride = _up8(4 * n)
    desc = d.conv(1, a_addr, b_addr, c_addr, p_addr, n=n, cin=cin, batch=batch, oh=oh, ow=ow,
                  kh=kh, kw=kw, a_stride=row_pitch, b_stride=b_stride, c_stride=c_stride,
                  img_stride=img_stride, c_pitch=c_pitch, sh=sh, sw=sw, dh=dh, dw=dw,
                  a_signed=a_signed, b_signed=b_signed, b_kmajor=b_kmajor, out_fmt="int32",
                  a_zp=x_zp, in_fmt="int4")
    assert _run(model, [desc]) == (1, d.ST_OK)
    got = _read_i32(model, c_addr, c_stride, batch * oh * ow, n)
    ref = nh_onnx_ref.conv_integer(x, _widen(wt, b_signed), x_zp, _widen(w_zp, b_signed),
                                   (sh, sw), (dh, dw))
    assert np.array_equal(got, _wrap(np.asarray(ref, dtype=np.int64).reshape(-1, n)))


@pytest.mark.parametrize("seed", range(8))
def test_int4_dwconv_vs_onnx(seed):
    rng = np.random.default_rng(0x3404 + seed)
    batch, cin, kh, kw, sh, sw, dh, dw, oh, ow, h, w = _conv_shape(rng)
    a_signed, b_signed = (bool(x) for x in rng.integers(0, 2, 2))
    x = _int8(rng, (batch, h, w, cin), a_signed)
    wt = _int4(rng, (kh, kw, cin), b_signed)
    x_zp = int(rng.integers(-128, 128) if a_signed else rng.integers(0, 256))
    w_zp = _int4(rng, cin, b_signed)
    c_pitch = _up8(cin)
    row_pitch = w * c_pitch
    img_stride = h * row_pitch
    model = _model()
    a_addr, b_addr, c_addr, p_addr = 0x0000, 0x1800, 0x2800, 0x3C00
    _store_nhwc(model, a_addr, x, c_pitch, row_pitch, img_stride)
    b_stride = _up8((cin + 1) // 2)
    _store_rows(model, b_addr, d.pack_int4(wt.reshape(kh * kw, cin)), b_stride)
    model.spad_write(p_addr, _records(rng, cin, w_zp))
    c_stride = _up8(4 * cin)
    desc = d.dwconv(1, a_addr, b_addr, c_addr, p_addr, ch=cin, batch=batch, oh=oh, ow=ow,
                    kh=kh, kw=kw, a_stride=row_pitch, b_stride=b_stride, c_stride=c_stride,
                    img_stride=img_stride, c_pitch=c_pitch, sh=sh, sw=sw, dh=dh, dw=dw,
                    a_signed=a_signed, b_signed=b_signed, out_fmt="int32", a_zp=x_zp,
                    in_fmt="int4")
    assert _run(model, [desc]) == (1, d.ST_OK)
    got = _read_i32(model, c_addr, c_stride, batch * oh * ow, cin)
    ref = nh_onnx_ref.dwconv_integer(x, _widen(wt, b_signed), x_zp, _widen(w_zp, b_signed),
                                     (sh, sw), (dh, dw))
    assert np.array_equal(got, _wrap(np.asarray(ref, dtype=np.int64).reshape(-1, cin)))


def _plain_matmul(**kw):
    return d.matmul(1, 0x0000, 0x1000, 0x2000, 0x3800, 8, 16, 16, 16, 16, 64,
                    out_fmt="int32", **kw)


@pytest.mark.parametrize("case", ["in_fmt_5", "in_fmt_15", "grouped", "a_plane", "head_n"])
def test_int4_descriptor_errors(case):
    model = _model()
    model.spad_write(0x3800, d.param_records(0, 0, 0, [0] * 32))
    cols = model.cfg.array_cols
    fields = {
        # IN_FMT 3 and 4 are FP8 (test_fp8_model.py); 5..15 stay reserved.
        "in_fmt_5": dict(in_fmt=5),
        "in_fmt_15": dict(in_fmt=15),
        # GROUPED with K = N*GROUP_K: a legal grouped shape with INT8 input.
        "grouped": dict(in_fmt="int4", grouped=True, group_k=1),
        "a_plane": dict(in_fmt="int4", a_plane="hi"),
        # HM_N with HEAD_N = ARRAY_COLS: legal with INT8, not with INT4.
        "head_n": dict(in_fmt="int4", hm_n=True, head_n=cols, kl=0, kl_heads=True),
    }[case]
    assert _run(model, [_plain_matmul(**fields)]) == (1, d.ST_DESC_ERR)
    # The same descriptor with INT8 input is legal (the slot of the head
    # mask case holds a header with every head kept).
    fields["in_fmt"] = "int8" if fields["in_fmt"] == "int4" else "int8"
    model = _model()
    model.spad_write(0x3800, d.param_records(0, 0, 0, [0] * 32))
    if case == "head_n":
        slot = model.slot_addr(0)
        model.spad_write(slot, struct.pack("<HHI", 0, 0, 0xFFFFFFFF))
    if case != "head_n":
        assert _run(model, [_plain_matmul(**fields)]) == (1, d.ST_OK)


def test_int4_head_mask_width_legal():
    """HM_N with HEAD_N = 2*ARRAY_COLS passes the static rules with INT4
    weights; HEAD_N = ARRAY_COLS does not."""
    from model import nh_checks
    cols = nh_model.ModelConfig.smallcell().array_cols
    for head_n, legal in ((2 * cols, True), (cols, False)):
        desc = _plain_matmul(in_fmt="int4", hm_n=True, head_n=head_n, kl=0, kl_heads=True)
        words = list(struct.unpack("<16I", desc))
        assert nh_checks.array_keep_ok(d.decode(desc), words, d.OP_MATMUL, cols) == legal
