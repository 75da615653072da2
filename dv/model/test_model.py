"""Self-tests of the reference model package (pytest).

Field positions are checked against the bit positions stated in the
descriptor specification (Descriptors, jobs and numerics), accumulators
against onnxruntime and NumPy, requantization against a Python integer
evaluation of the formula, and DMA transfers against a byte-by-byte loop.
"""

import dataclasses
import struct
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import nh_desc as d  # noqa: E402

# ---------------------------------------------------------------------------
# Descriptor encoders
# ---------------------------------------------------------------------------


def _w(desc, n):
    return struct.unpack_from("<I", desc, 4 * n)[0]


def test_constants_from_headers():
    assert d.OP_MATMUL == 0x20 and d.OP_DWCONV == 0x22 and d.OP_ATTN == 0x50
    assert d.ST_OK == 0 and d.ST_ABORTED == 7 and d.ST_NO_ENGINE == 2
    assert d.FLT_DESC == 1 and d.FLT_SW_ABORT == 16
    assert d.HDR_JOB == (15, 8) and d.HDR_FENCE == 27
    assert d.DESC_BYTES == 64 and d.REC_BYTES == 16 and d.PREC_BYTES == 16
    assert d.REG_RING0 == 0x40 and d.RING_CONS == 0x10


def test_missing_definition_fails(tmp_path, monkeypatch):
    import importlib

    inc = Path(d.__file__).resolve().parents[2] / "rtl" / "include"
    text = (inc / "nh_defs.vh").read_text().replace("`define NH_OP_MATMUL", "`define NH_XX")
    (tmp_path / "nh_defs.vh").write_text(text)
    (tmp_path / "nh_regs.vh").write_text((inc / "nh_regs.vh").read_text())
    monkeypatch.setenv("NH_INCLUDE_DIR", str(tmp_path))
    spec = importlib.util.spec_from_file_location("nh_desc_copy", d.__file__)
    mod = importlib.util.module_from_spec(spec)
    with pytest.raises(ImportError, match="NH_OP_MATMUL"):
        spec.loader.exec_module(mod)


def test_header_fields():
    desc = d.nop(0xA5, wait=3, signal=12, fence=True, kl=9)
    assert len(desc) == 64
    w0 = _w(desc, 0)
    assert w0 & 0xFF == 0x00
    assert (w0 >> 8) & 0xFF == 0xA5
    assert (w0 >> 16) & 0xF == 3 and (w0 >> 20) & 1 == 1
    assert (w0 >> 21) & 0xF == 12 and (w0 >> 25) & 1 == 1
    assert (w0 >> 26) & 1 == 0 and (w0 >> 27) & 1 == 1
    assert _w(desc, 1) == 9 | (1 << 4)
    assert all(_w(desc, n) == 0 for n in range(2, 16))
    with pytest.raises(ValueError):
        d.nop(256)
    with pytest.raises(ValueError):
        d.nop(1, wait=16)
    with pytest.raises(TypeError):
        d.nop(1, bogus=1)


def test_job_descriptors():
    jb = d.job_begin(7, deadline=123456)
    assert _w(jb, 0) == 0x01 | (7 << 8) and _w(jb, 2) == 123456
    je = d.job_end(7, 0x12_3456_7890, irq=True)
    assert _w(je, 0) == 0x02 | (7 << 8) | (1 << 26)
    assert _w(je, 2) == 0x3456_7890 and _w(je, 3) == 0x12
    assert _w(d.fence(2), 0) == 0x03 | (2 << 8)


def test_dma_fields():
    desc = d.dma(4, 3, "wr", 0xAB_1234_5678, 0x777, 300, rows=5, planes=6, mem_rs=1000,
                 mem_ps=9000, spad_rs=304, spad_ps=2000, pad=(1, 2, 3, 4), pad_byte=0x5A,
                 max_len=15)
    w2 = _w(desc, 2)
    assert _w(desc, 0) & 0xFF == 0x10
    assert w2 & 3 == 3 and (w2 >> 2) & 3 == 1 and (w2 >> 4) & 3 == 0
    assert (w2 >> 8) & 0xFF == 0x5A and (w2 >> 16) & 0xFF == 15 and w2 >> 24 == 0
    assert _w(desc, 3) == 0x1234_5678 and _w(desc, 4) == 0xAB
    assert _w(desc, 5) == 0x777
    assert _w(desc, 6) == 300 | (5 << 16) and _w(desc, 7) == 6
    assert [_w(desc, n) for n in (8, 9, 10, 11)] == [1000, 9000, 304, 2000]
    assert _w(desc, 12) == 1 | (2 << 16) and _w(desc, 13) == 3 | (4 << 16)
    assert _w(desc, 14) == 0 and _w(desc, 15) == 0
    g = d.dma(0, 0, 0, 0, 0, 1, gather=True, scatter=True)
    assert (_w(g, 2) >> 4) & 3 == 3


def test_array_fields():
    desc = d.matmul(9, 0x100, 0x208, 0x310, 0x418, m=33, n=17, k=65, a_stride=72, b_stride=80,
                    c_stride=24, a_signed=True, b_signed=False, a_kmajor=True, b_kmajor=True,
                    out_fmt="int32", out_signed=False, bias=False, clip=(3, 250), a_zp=-2,
                    out_zp=200)
    w2 = _w(desc, 2)
    assert _w(desc, 0) & 0xFF == 0x20
    assert w2 & 0xF == 0b1101
    assert (w2 >> 4) & 3 == 1 and (w2 >> 6) & 1 == 0 and (w2 >> 7) & 1 == 1
    assert (w2 >> 8) & 0x1F == 0 and (w2 >> 13) & 1 == 0
    assert (w2 >> 16) & 0xFF == 0xFE and w2 >> 24 == 200
    assert _w(desc, 3) == 3 | (250 << 8)
    assert [_w(desc, n) for n in range(4, 11)] == [0x100, 0x208, 0x310, 0x418, 72, 80, 24]
    assert _w(desc, 11) == 33 | (17 << 16) and _w(desc, 12) == 65
    cv = d.conv(1, 0, 8, 16, 24, n=5, cin=3, batch=2, oh=7, ow=9, kh=3, kw=5, a_stride=88,
                b_stride=120, c_stride=8, img_stride=1000, c_pitch=8, sh=2, sw=3, dh=4, dw=5,
                out_signed=True)
    assert _w(cv, 0) & 0xFF == 0x21
    assert _w(cv, 3) >> 16 == 8
    assert _w(cv, 11) >> 16 == 5 and _w(cv, 12) == 3 | (2 << 16)
    assert _w(cv, 13) == 3 | (5 << 4) | (2 << 8) | (3 << 12) | (4 << 16) | (5 << 20)
    assert _w(cv, 14) == 7 | (9 << 16) and _w(cv, 15) == 1000
    assert (_w(cv, 2) >> 13) & 1 == 1
    dw = d.dwconv(1, 0, 8, 16, 24, ch=6, batch=1, oh=2, ow=2, kh=3, kw=3, a_stride=64,
                  b_stride=8, c_stride=8, img_stride=0, c_pitch=8)
    assert _w(dw, 0) & 0xFF == 0x22 and _w(dw, 11) >> 16 == 6 and _w(dw, 12) & 0xFFFF == 6


def test_param_records_layout():
    rec = d.param_records([5, -7], [1 << 30, -(1 << 31)], [0, 31], [-1, 3])
    assert len(rec) == 32
    assert struct.unpack_from("<ii", rec, 0) == (5, 1 << 30)
    assert rec[8] == 0 and rec[9] == 0xFF and rec[10:16] == bytes(6)
    assert struct.unpack_from("<ii", rec, 16) == (-7, -(1 << 31))
    assert rec[24] == 31 and rec[25] == 3


def test_decode_roundtrip():
    desc = d.dma(3, 1, 0, 0x1000, 0x20, 17, rows=2, planes=3, pad=(1, 0, 2, 0), kl=4)
    fields = d.decode(desc)
    assert fields["op"] == "DMA" and fields["chan"] == 1 and fields["rows"] == 2
    assert fields["pad"] == (1, 0, 2, 0) and fields["kl"] == 4
    assert d.decode(d.raw([0xEE]))["op"].startswith("ILLEGAL")


def test_ring_wrap():
    mem = bytearray(0x1000)
    ring = d.Ring(0x100, 4)
    descs = [d.nop(n) for n in range(3)]
    assert ring.push(mem, descs) == 3
    with pytest.raises(d.RingFull):
        ring.push(mem, d.nop(9))
    ring.retire(2)
    assert ring.push(mem, [d.nop(10), d.nop(11)]) == 1
    assert mem[0x100 + 3 * 64 + 1] == 10 and mem[0x100 + 0 * 64 + 1] == 11
    assert ring.pending() == 3


# ---------------------------------------------------------------------------
# Test utilities
# ---------------------------------------------------------------------------

from model import nh_checks, nh_dma_model, nh_model, nh_numerics, nh_onnx_ref  # noqa: E402

RING_BASE = 0x0010_0000
REC_BASE = 0x0020_0000


def _up8(value):
    return (value + 7) // 8 * 8


_CONFIGS = (nh_model.ModelConfig.smallcell, nh_model.ModelConfig.macrocell)


def _new_model(cfg=None):
    return nh_model.NpuModel(cfg or nh_model.ModelConfig.smallcell(mem_size=4 << 20))


def _run_jobs(model, descs, ring=0, size=64, base=RING_BASE):
    view = d.Ring(base + ring * 0x10000, size)
    model.setup_ring(ring, view.base, size)
    model.doorbell(ring, view.push(model, descs))
    model.run()
    return view


def _job(job, body, rec=REC_BASE):
    return [d.job_begin(job)] + list(body) + [d.job_end(job, rec)]


def _record(model, addr):
    job, status = struct.unpack("<II", model.read(addr, 8))
    return job, status


# ---------------------------------------------------------------------------
# MATMUL, CONV, DWCONV against onnxruntime and NumPy
# ---------------------------------------------------------------------------


def _rand_bytes(rng, shape, signed):
    if signed:
        return rng.integers(-128, 128, shape).astype(np.int8)
    return rng.integers(0, 256, shape).astype(np.uint8)


def _zp(rng, signed, size=None):
    return rng.integers(-128, 128, size) if signed else rng.integers(0, 256, size)


def _store_matrix(model, addr, mat, stride):
    """Row r of mat at addr + r*stride."""
    for r in range(mat.shape[0]):
        model.spad_write(addr + r * stride, mat[r].view(np.uint8).tobytes())


@pytest.mark.parametrize("seed", range(12))
def test_matmul_int32_vs_onnx_and_numpy(seed):
    rng = np.random.default_rng(seed)
    m, n, k = (int(x) for x in rng.integers(1, 40, 3))
    a_signed, b_signed, a_kmajor, b_kmajor = (bool(x) for x in rng.integers(0, 2, 4))
    a = _rand_bytes(rng, (m, k), a_signed)
    b = _rand_bytes(rng, (k, n), b_signed)
    a_zp = int(_zp(rng, a_signed))
    b_zp = _zp(rng, b_signed, n)
    bias = rng.integers(-(1 << 31), 1 << 31, n)
    use_bias = bool(seed % 2)
    model = _new_model()
    a_addr, b_addr, c_addr, p_addr = 0x0000, 0x1000, 0x2000, 0x3800
    a_stride = _up8(m if a_kmajor else k) + 8 * int(rng.integers(0, 3))
    b_stride = _up8(n if b_kmajor else k) + 8 * int(rng.integers(0, 3))
    c_stride = _up8(4 * n)
    _store_matrix(model, a_addr, a.T.copy() if a_kmajor else a, a_stride)
    _store_matrix(model, b_addr, b if b_kmajor else b.T.copy(), b_stride)
    model.spad_write(p_addr, d.param_records(bias, 0, 0, b_zp))
    desc = d.matmul(1, a_addr, b_addr, c_addr, p_addr, m, n, k, a_stride, b_stride, c_stride,
                    a_signed=a_signed, b_signed=b_signed, a_kmajor=a_kmajor, b_kmajor=b_kmajor,
                    out_fmt="int32", bias=use_bias, a_zp=a_zp)
    _run_jobs(model, _job(1, [desc]))
    assert _record(model, REC_BASE) == (1, d.ST_OK)
    got = np.array([np.frombuffer(model.spad_read(c_addr + r * c_stride, 4 * n), "<i4")
                    for r in range(m)])
    ref_onnx = nh_onnx_ref.matmul_integer(a, b, a_zp, b_zp.astype(b.dtype))
    ref_np = np.einsum("mk,kn->mn", a.astype(np.int64) - a_zp,
                       b.astype(np.int64) - b_zp[None, :])
    assert np.array_equal(ref_onnx.astype(np.int64), ref_np)
    expect = ref_np + (bias[None, :] if use_bias else 0)
    expect = ((expect + (1 << 31)) % (1 << 32)) - (1 << 31)
    assert np.array_equal(got.astype(np.int64), expect)


def _conv_case(rng, depthwise):
    batch = int(rng.integers(1, 3))
    cin = int(rng.integers(1, 10))
    n = cin if depthwise else int(rng.integers(1, 7))
    kh, kw = (int(x) for x in rng.integers(1, 4, 2))
    sh, sw = (int(x) for x in rng.integers(1, 4, 2))
    dh, dw = (int(x) for x in rng.integers(1, 3, 2))
    oh, ow = (int(x) for x in rng.integers(1, 6, 2))
    h = (oh - 1) * sh + (kh - 1) * dh + 1
    w = (ow - 1) * sw + (kw - 1) * dw + 1
    return batch, cin, n, kh, kw, sh, sw, dh, dw, oh, ow, h, w


def _conv_numpy(x, wt, x_zp, w_zp, sh, sw, dh, dw, oh, ow):
    """Sum over taps of shifted input windows times weights (OHWI weights)."""
    acc = np.zeros((x.shape[0], oh, ow, wt.shape[0]), dtype=np.int64)
    for ky in range(wt.shape[1]):
        for kx in range(wt.shape[2]):
            y0, x0 = ky * dh, kx * dw
            win = x[:, y0:y0 + (oh - 1) * sh + 1:sh, x0:x0 + (ow - 1) * sw + 1:sw]
            acc += np.einsum("bhwc,nc->bhwn", win.astype(np.int64) - x_zp,
                             wt[:, ky, kx, :].astype(np.int64) - w_zp[:, None])
    return acc


def _store_input(model, addr, x, c_pitch, row_pitch, img_stride):
    for img in range(x.shape[0]):
        for y in range(x.shape[1]):
            for xx in range(x.shape[2]):
                model.spad_write(addr + img * img_stride + y * row_pitch + xx * c_pitch,
                                 x[img, y, xx].view(np.uint8).tobytes())


def _read_out(model, c_addr, c_stride, rows, n):
    return np.array([np.frombuffer(model.spad_read(c_addr + r * c_stride, 4 * n), "<i4")
                     for r in range(rows)]).astype(np.int64)


@pytest.mark.parametrize("seed", range(10))
def test_conv_int32_vs_onnx_and_numpy(seed):
    rng = np.random.default_rng(100 + seed)
    batch, cin, n, kh, kw, sh, sw, dh, dw, oh, ow, h, w = _conv_case(rng, False)
    a_signed, b_signed, b_kmajor = (bool(x) for x in rng.integers(0, 2, 3))
    x = _rand_bytes(rng, (batch, h, w, cin), a_signed)
    wt = _rand_bytes(rng, (n, kh, kw, cin), b_signed)
    x_zp = int(_zp(rng, a_signed))
    w_zp = _zp(rng, b_signed, n)
    c_pitch = _up8(cin) + 8 * int(rng.integers(0, 2))
    row_pitch = w * c_pitch + 8 * int(rng.integers(0, 2))
    img_stride = h * row_pitch + 8 * int(rng.integers(0, 2))
    model = _new_model(nh_model.ModelConfig.macrocell(mem_size=4 << 20))
    a_addr, b_addr, c_addr, p_addr = 0x0, 0x20000, 0x30000, 0x40000
    taps = kh * kw
    if b_kmajor:
        b_stride = _up8(n)
        for ky in range(kh):
            for kx in range(kw):
                for c in range(cin):
                    kidx = (ky * kw + kx) * c_pitch + c
                    column = wt[:, ky, kx, c].view(np.uint8).tobytes()
                    model.spad_write(b_addr + kidx * b_stride, column)
    else:
        b_stride = _up8(taps * c_pitch)
        for j in range(n):
            for t in range(taps):
                model.spad_write(b_addr + j * b_stride + t * c_pitch,
                                 wt[j, t // kw, t % kw].view(np.uint8).tobytes())
    _store_input(model, a_addr, x, c_pitch, row_pitch, img_stride)
    model.spad_write(p_addr, d.param_records(0, 0, 0, w_zp))
    c_stride = _up8(4 * n)
    desc = d.conv(2, a_addr, b_addr, c_addr, p_addr, n=n, cin=cin, batch=batch, oh=oh, ow=ow,
                  kh=kh, kw=kw, a_stride=row_pitch, b_stride=b_stride, c_stride=c_stride,
                  img_stride=img_stride, c_pitch=c_pitch, sh=sh, sw=sw, dh=dh, dw=dw,
                  a_signed=a_signed, b_signed=b_signed, b_kmajor=b_kmajor, out_fmt="int32",
                  bias=False, a_zp=x_zp)
    _run_jobs(model, _job(2, [desc]))
    assert _record(model, REC_BASE) == (2, d.ST_OK)
    got = _read_out(model, c_addr, c_stride, batch * oh * ow, n)
    ref_onnx = nh_onnx_ref.conv_integer(x, wt, x_zp, w_zp.astype(wt.dtype), (sh, sw), (dh, dw))
    ref_np = _conv_numpy(x, wt, x_zp, w_zp, sh, sw, dh, dw, oh, ow)
    assert np.array_equal(ref_onnx.astype(np.int64), ref_np)
    assert np.array_equal(got, ref_np.reshape(-1, n))


@pytest.mark.parametrize("seed", range(8))
def test_dwconv_int32_vs_onnx_and_numpy(seed):
    rng = np.random.default_rng(200 + seed)
    batch, cin, n, kh, kw, sh, sw, dh, dw, oh, ow, h, w = _conv_case(rng, True)
    a_signed, b_signed = (bool(x) for x in rng.integers(0, 2, 2))
    x = _rand_bytes(rng, (batch, h, w, cin), a_signed)
    wt = _rand_bytes(rng, (kh, kw, cin), b_signed)
    x_zp = int(_zp(rng, a_signed))
    w_zp = _zp(rng, b_signed, cin)
    c_pitch = _up8(cin)
    row_pitch = w * c_pitch
    img_stride = h * row_pitch + 8
    model = _new_model(nh_model.ModelConfig.macrocell(mem_size=4 << 20))
    a_addr, b_addr, c_addr, p_addr = 0x0, 0x20000, 0x30000, 0x40000
    b_stride = _up8(cin) + 8
    for t in range(kh * kw):
        model.spad_write(b_addr + t * b_stride, wt[t // kw, t % kw].view(np.uint8).tobytes())
    _store_input(model, a_addr, x, c_pitch, row_pitch, img_stride)
    model.spad_write(p_addr, d.param_records(0, 0, 0, w_zp))
    c_stride = _up8(4 * cin)
    desc = d.dwconv(3, a_addr, b_addr, c_addr, p_addr, ch=cin, batch=batch, oh=oh, ow=ow, kh=kh,
                    kw=kw, a_stride=row_pitch, b_stride=b_stride, c_stride=c_stride,
                    img_stride=img_stride, c_pitch=c_pitch, sh=sh, sw=sw, dh=dh, dw=dw,
                    a_signed=a_signed, b_signed=b_signed, out_fmt="int32", bias=False,
                    a_zp=x_zp)
    _run_jobs(model, _job(3, [desc]))
    assert _record(model, REC_BASE) == (3, d.ST_OK)
    got = _read_out(model, c_addr, c_stride, batch * oh * ow, cin)
    ref_onnx = nh_onnx_ref.dwconv_integer(x, wt, x_zp, w_zp.astype(wt.dtype), (sh, sw), (dh, dw))
    # NumPy: a depthwise kernel is the diagonal of a dense OHWI kernel.
    dense = np.zeros((cin, kh, kw, cin), dtype=np.int64)
    for c in range(cin):
        dense[c, :, :, c] = wt[:, :, c].astype(np.int64) - w_zp[c]
    ref_np = _conv_numpy(x, dense, x_zp, np.zeros(cin, dtype=np.int64), sh, sw, dh, dw, oh, ow)
    assert np.array_equal(ref_onnx.astype(np.int64), ref_np)
    assert np.array_equal(got, ref_np.reshape(-1, cin))


# ---------------------------------------------------------------------------
# Requantization against Python integers
# ---------------------------------------------------------------------------


def _requant_ref(v, mult, shift, out_zp, out_signed, clip):
    """The formula of the specification in Python's unbounded integers."""
    s = 31 + shift
    q = (v * mult + (1 << (s - 1))) >> s
    r = q + out_zp
    lo, hi = (-128, 127) if out_signed else (0, 255)
    r = min(max(r, lo), hi)
    if clip is not None:
        r = min(max(r, clip[0]), clip[1])
    return r & 0xFF


def test_requant_rounding_vs_bigint():
    rng = np.random.default_rng(7)
    rows, cols = 64, 48
    v = rng.integers(-(1 << 31), 1 << 31, (rows, cols))
    v[0, :8] = [-(1 << 31), (1 << 31) - 1, 0, 1, -1, 2, -2, 3]
    mult = rng.integers(-(1 << 31), 1 << 31, cols)
    mult[:4] = [-(1 << 31), (1 << 31) - 1, 1 << 30, 1]
    shift = rng.integers(0, 32, cols)
    shift[:2] = [0, 31]
    for out_signed, clip in ((True, None), (False, None), (True, (-20, 90)), (False, (5, 200))):
        out_zp = int(rng.integers(-128, 128)) if out_signed else int(rng.integers(0, 256))
        got = nh_numerics.requantize(v, mult, shift, out_zp & 0xFF, out_signed, clip is not None,
                                     (clip or (0, 0))[0] & 0xFF, (clip or (0, 0))[1] & 0xFF)
        for r in range(rows):
            for c in range(cols):
                ref = _requant_ref(int(v[r, c]), int(mult[c]), int(shift[c]), out_zp, out_signed,
                                   clip)
                assert got[r, c] == ref, (r, c)


def test_requant_ties_toward_positive_infinity():
    # v * 2^30 >> 31 is v / 2: halves round toward +infinity.
    v = np.array([[1, -1, 3, -3, 5, -5]])
    got = nh_numerics.requantize(v, [1 << 30] * 6, [0] * 6, 0, True, False, 0, 0)
    assert got.view(np.int8).tolist() == [[1, 0, 2, -1, 3, -2]]


@pytest.mark.parametrize("seed", range(4))
def test_matmul_int8_output_end_to_end(seed):
    """DMA in, MATMUL with requantized INT8 output, DMA out; expected values
    from onnxruntime accumulators and the integer formula."""
    rng = np.random.default_rng(300 + seed)
    m, n, k = (int(x) for x in rng.integers(1, 24, 3))
    a = _rand_bytes(rng, (m, k), False)
    b = _rand_bytes(rng, (k, n), True)
    a_zp, b_zp = int(rng.integers(0, 256)), rng.integers(-128, 128, n)
    bias = rng.integers(-5000, 5000, n)
    mult = rng.integers(1 << 28, 1 << 31, n)
    shift = rng.integers(0, 12, n)
    out_zp = int(rng.integers(-20, 20))
    clip = (-100, 100) if seed % 2 else None
    model = _new_model()
    mem_a, mem_b, mem_p, mem_c = 0x1000, 0x9000, 0x11000, 0x12000
    model.write(mem_a, a.tobytes())
    model.write(mem_b, b.T.copy().view(np.uint8).tobytes())
    model.write(mem_p, d.param_records(bias, mult, shift, b_zp))
    a_stride, b_stride, c_stride = _up8(k), _up8(k), _up8(n)
    sp_a, sp_b, sp_p, sp_c = 0x0, 0x1000, 0x2000, 0x2800
    body = [
        d.dma(9, 0, "rd", mem_a, sp_a, k, rows=m, mem_rs=k, spad_rs=a_stride, signal=0),
        d.dma(9, 1, "rd", mem_b, sp_b, k, rows=n, mem_rs=k, spad_rs=b_stride, signal=1),
        d.dma(9, 2, "rd", mem_p, sp_p, 16 * n, signal=2),
        d.matmul(9, sp_a, sp_b, sp_c, sp_p, m, n, k, a_stride, b_stride, c_stride, a_zp=a_zp,
                 out_zp=out_zp, clip=clip, wait=0, signal=3),
        d.nop(9, wait=1),
        d.nop(9, wait=2),
        d.dma(9, 3, "wr", mem_c, sp_c, n, rows=m, mem_rs=n, spad_rs=c_stride, wait=3),
    ]
    _run_jobs(model, _job(9, body))
    assert _record(model, REC_BASE) == (9, d.ST_OK)
    acc = nh_onnx_ref.matmul_integer(a, b, a_zp, b_zp.astype(np.int8)).astype(np.int64)
    expect = bytes(
        _requant_ref(int(acc[r, c]) + int(bias[c]), int(mult[c]), int(shift[c]), out_zp, True,
                     clip) for r in range(m) for c in range(n))
    assert model.read(mem_c, m * n) == expect


# ---------------------------------------------------------------------------
# DMA against byte-by-byte loops
# ---------------------------------------------------------------------------


def _bursts_by_beats(addr, nbytes, beat, max_len):
    """Burst spans from a walk over beats: a new burst at max_len + 1 beats or
    at a 4 KiB boundary."""
    first = addr // beat
    last = (addr + nbytes - 1) // beat
    spans = []
    for beat_no in range(first, last + 1):
        b_addr = beat_no * beat
        if not spans or spans[-1][1] == max_len + 1 or b_addr % 4096 == 0:
            spans.append([b_addr, 0])
        spans[-1][1] += 1
    return [tuple(s) for s in spans]


@pytest.mark.parametrize("beat", [8, 32])
def test_burst_split_rule(beat):
    rng = np.random.default_rng(beat)
    for _ in range(300):
        addr = int(rng.integers(0, 3 * 4096))
        nbytes = int(rng.integers(1, 3000))
        max_len = int(rng.choice([0, 1, 3, 15, 255]))
        got = [(b.axaddr, b.beats) for b in nh_dma_model.split_row(addr, nbytes, beat, max_len)]
        assert got == _bursts_by_beats(addr, nbytes, beat, max_len)


def _dma_ref(mem, spad, f):
    """Byte-by-byte loop of a DMA descriptor (no overlap between rows)."""
    pt, pb, pl, pr = f["pad"]
    size = len(spad)
    for z in range(f["planes"]):
        if f["dir"] == 0:
            for r in range(pt + f["rows"] + pb):
                for x in range(pl + f["row_bytes"] + pr):
                    dst = (f["spad"] + z * f["spad_ps"] + r * f["spad_rs"] + x) % size
                    y, col = r - pt, x - pl
                    if 0 <= y < f["rows"] and 0 <= col < f["row_bytes"]:
                        spad[dst] = mem[f["mem"] + z * f["mem_ps"] + y * f["mem_rs"] + col]
                    else:
                        spad[dst] = f["pad_byte"]
        else:
            for y in range(f["rows"]):
                for x in range(f["row_bytes"]):
                    if f["dir"] == 1:
                        src = (f["spad"] + z * f["spad_ps"] + y * f["spad_rs"] + x) % size
                        mem[f["mem"] + z * f["mem_ps"] + y * f["mem_rs"] + x] = spad[src]
                    else:
                        src = (f["mem"] + z * f["mem_ps"] + y * f["mem_rs"] + x) % size
                        dst = (f["spad"] + z * f["spad_ps"] + y * f["spad_rs"] + x) % size
                        spad[dst] = spad[src]


@pytest.mark.parametrize("seed", range(12))
def test_dma_halo_unaligned_vs_byte_loop(seed):
    rng = np.random.default_rng(400 + seed)
    model = _new_model(_CONFIGS[seed % 2](mem_size=4 << 20))
    mem_init = rng.integers(0, 256, 1 << 18).astype(np.uint8)
    model.write(0, mem_init.tobytes())
    spad_init = rng.integers(0, 256, model.cfg.spad_bytes).astype(np.uint8)
    model.spad_write(0, spad_init.tobytes())
    direction = seed % 3
    row_bytes = int(rng.integers(1, 90))
    rows, planes = int(rng.integers(1, 6)), int(rng.integers(1, 4))
    pad = tuple(int(x) for x in rng.integers(0, 4, 4)) if direction == 0 else (0, 0, 0, 0)
    width = pad[2] + row_bytes + pad[3]
    spad_rs = width + int(rng.integers(0, 9))
    spad_ps = spad_rs * (pad[0] + rows + pad[1]) + int(rng.integers(0, 9))
    mem_rs = row_bytes + int(rng.integers(0, 200))
    mem_ps = mem_rs * rows + int(rng.integers(0, 300))
    # Scratchpad regions straddle the end of the scratchpad (addresses wrap).
    spad = model.cfg.spad_bytes - int(rng.integers(1, spad_ps * planes + 2))
    mem = int(rng.integers(1, 4096 * 8))
    if direction == 2:
        mem = int(rng.integers(0, 4000))  # source scratchpad address, disjoint from the target
        spad = 8000 + int(rng.integers(0, 100))
    desc = d.dma(4, seed % 4, direction, mem, spad, row_bytes, rows, planes, mem_rs, mem_ps,
                 spad_rs, spad_ps, pad=pad, pad_byte=int(rng.integers(0, 256)),
                 max_len=int(rng.choice([0, 2, 255])))
    ref_mem = bytearray(model.read(0, 1 << 18))
    ref_spad = bytearray(spad_init.tobytes())
    _dma_ref(ref_mem, ref_spad, d.decode(desc))
    _run_jobs(model, _job(4, [desc], rec=0x3F_0000))
    assert _record(model, 0x3F_0000) == (4, d.ST_OK)
    assert model.read(0, 1 << 18) == bytes(ref_mem)
    assert model.spad_read(0, model.cfg.spad_bytes) == bytes(ref_spad)


# ---------------------------------------------------------------------------
# Rings, jobs, records, faults
# ---------------------------------------------------------------------------


def test_ring_wrap_and_records():
    model = _new_model()
    view = d.Ring(RING_BASE, 5)
    model.setup_ring(0, RING_BASE, 5)
    jobs_done = []
    for job in range(1, 8):
        descs = [d.job_begin(job), d.nop(job, signal=1), d.job_end(job, REC_BASE + 16 * job)]
        # Only 4 slots can be pending: push what fits, run, push the rest.
        model.doorbell(0, view.push(model, descs[:2]))
        model.run()
        view.retire(model.rings[0].cons)
        model.doorbell(0, view.push(model, descs[2:]))
        model.run()
        view.retire(model.rings[0].cons)
        jobs_done.append(job)
        assert model.rings[0].cons == model.rings[0].prod == view.prod
    assert [r.job for r in model.records] == jobs_done
    for job in jobs_done:
        assert _record(model, REC_BASE + 16 * job) == (job, d.ST_OK)
        care = model.mem_care(REC_BASE + 16 * job, REC_BASE + 16 * job + 16)
        assert care.tolist() == [True] * 8 + [False] * 8
    assert model.irq_status & model.IRQ_DONE
    assert model.rings[0].state == d.RING_ST_IDLE


def test_ring0_first_at_job_boundary():
    model = _new_model()
    ring1 = d.Ring(RING_BASE + 0x10000, 16)
    model.setup_ring(1, ring1.base, 16)
    jobs = _job(21, [], REC_BASE + 0x100) + _job(22, [], REC_BASE + 0x110)
    model.doorbell(1, ring1.push(model, jobs))
    ring0 = d.Ring(RING_BASE, 16)
    model.setup_ring(0, ring0.base, 16)
    model.doorbell(0, ring0.push(model, _job(10, [], REC_BASE)))
    model.run()
    assert [r.job for r in model.records] == [10, 21, 22]
    assert [r.ring for r in model.records] == [0, 1, 1]


@pytest.mark.parametrize("cfg", _CONFIGS)
def test_dma_error_log_severity_and_address(cfg):
    model = _new_model(cfg(mem_size=4 << 20))
    # DMA read faults log only: the job completes with the burst's status.
    sev = model.faults.sev
    sev[d.FLT_DMA_RD] = d.SEV_LOG
    model.write(0x8000, bytes(range(256)) * 8)
    model.spad_write(0, bytes([0xEE]) * 2048)
    err_lo = 0x8000 + 700
    model.axi_error(err_lo, err_lo + 1, "decerr", "read")
    desc = d.dma(5, 0, "rd", 0x8000 + 3, 0, 1000, rows=2, mem_rs=1024, spad_rs=1000, max_len=3)
    _run_jobs(model, _job(5, [desc]))
    assert _record(model, REC_BASE) == (5, d.ST_AXI_DECERR)
    beat = model.cfg.beat_bytes
    spans = _bursts_by_beats(0x8000 + 3, 1000, beat, 3)
    first_bad = next(a for a, n in spans if a < err_lo + 1 and err_lo < a + n * beat)
    assert model.faults.first_src == d.FLT_DMA_RD and model.faults.first_info == first_bad
    assert model.faults.first_job == 5
    # Bytes before the failing burst landed; the failing burst's did not.
    assert model.spad_read(0, first_bad - 0x8000 - 3) == model.read(0x8000 + 3, first_bad - 0x8003)
    fail_end = first_bad + 4 * beat - 0x8003
    assert model.spad_read(first_bad - 0x8003, 4 * beat) == bytes([0xEE]) * (4 * beat)
    # Later bursts (and the second row) are not determined.
    care = model.spad_care(0, 2000)
    assert care[:fail_end].all() and not care[fail_end:2000].any()


def test_abort_halts_ring_and_other_ring_continues():
    model = _new_model()
    model.axi_error(0x9000, 0x9008, "slverr", "read")
    model.spad_write(0x100, bytes([0x11]) * 64)
    job = _job(7, [
        d.dma(7, 0, "rd", 0x2000, 0x800, 64),
        d.dma(7, 1, "rd", 0x9000, 0x100, 64),
        d.dma(7, 2, "wr", 0x30000, 0x800, 64),
    ]) + _job(8, [], REC_BASE + 0x40)
    view0 = d.Ring(RING_BASE, 32)
    model.setup_ring(0, RING_BASE, 32)
    model.doorbell(0, view0.push(model, job))
    view1 = d.Ring(RING_BASE + 0x10000, 32)
    model.setup_ring(1, view1.base, 32)
    model.doorbell(1, view1.push(model, _job(30, [], REC_BASE + 0x80)))
    model.irq_mask = 3
    model.run()
    assert model.rings[0].state == d.RING_ST_HALTED
    assert model.rings[0].cons == model.rings[0].prod
    assert [r.job for r in model.records] == [30]
    assert model.read(REC_BASE, 16) == bytes(16)  # no record of the aborted job
    assert model.faults.first_src == d.FLT_DMA_RD and model.faults.first_info == 0x9000
    assert model.irq_fault and model.faults.status == 1 << d.FLT_DMA_RD
    # Everything the aborted job could write is not determined; nothing else.
    care = model.spad_care()
    assert not care[0x800:0x840].any() and not care[0x100:0x140].any()
    assert care[:0x100].all() and care[0x140:0x800].all() and care[0x840:].all()
    assert not model.mem_care(0x30000, 0x30040).any() and model.mem_care(0x30040, 0x31000).all()
    # A halted ring fetches nothing until restart; then it runs again.
    model.clear_axi_errors()
    view0.retire(model.rings[0].cons)
    model.doorbell(0, view0.push(model, _job(9, [], REC_BASE + 0xC0)))
    model.run()
    assert [r.job for r in model.records] == [30]
    assert model.reg_read(d.REG_RING0 + d.RING_STATE) == d.RING_ST_HALTED
    model.reg_write(d.REG_RING0 + d.RING_CTRL, 3)  # enable and restart
    model.run()
    assert [r.job for r in model.records] == [30, 9]
    assert model.rings[0].state == d.RING_ST_IDLE


def test_no_engine_and_descriptor_errors():
    # A configuration without the attention sequencer: ATTN has no engine.
    model = _new_model(dataclasses.replace(nh_model.ModelConfig.smallcell(mem_size=4 << 20),
                                           attn_engine=False))
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    body = [
        d.opcode_only(d.OP_ATTN, 3),
        d.conv(3, 0, 8, 16, 24, n=1, cin=1, batch=1, oh=1, ow=1, kh=0, kw=1, a_stride=8,
               b_stride=8, c_stride=8, img_stride=8, c_pitch=8),
    ]
    _run_jobs(model, _job(3, body))
    assert _record(model, REC_BASE) == (3, d.ST_NO_ENGINE)
    assert [e.src for e in model.faults.events] == [d.FLT_DESC, d.FLT_DESC]
    assert [x.status for x in model.log if x.op in ("ATTN", "CONV")] == [d.ST_NO_ENGINE,
                                                                         d.ST_DESC_ERR]
    assert model.faults.counts[d.FLT_DESC] == 2


@pytest.mark.parametrize("desc", [
    d.raw([d.OP_MATMUL | (1 << 8) | (1 << 28)]),  # reserved header bit
    d.raw([0x77 | (1 << 8)]),  # unknown opcode
    d.dma(1, 0, 3, 0, 0, 1),  # DIR 3
    d.dma(1, 0, "wr", 0, 0, 1, pad=(1, 0, 0, 0)),  # halo on a write
    d.dma(1, 0, "rd", 0, 0, 1, gather=True),  # gather is reserved this release
    d.matmul(1, 4, 8, 16, 24, 1, 1, 1, 8, 8, 8),  # A address not 8-aligned
    d.matmul(1, 0, 8, 16, 24, 1, 1, 1, 8, 8, 8, in_fmt=5),  # IN_FMT 5: reserved
    d.nop(2),  # job id differs from the running job
])
def test_descriptor_error_aborts(desc):
    model = _new_model()
    _run_jobs(model, _job(1, [desc]))
    assert model.records == []
    assert model.faults.first_src == d.FLT_DESC and model.faults.first_job == 1
    assert model.rings[0].state == d.RING_ST_HALTED


def test_descriptor_outside_job_is_recorded_only():
    model = _new_model()
    _run_jobs(model, [d.nop(1)] + _job(2, []))
    assert [r.job for r in model.records] == [2]
    assert model.rings[0].state == d.RING_ST_IDLE
    assert model.faults.first_src == d.FLT_DESC and model.faults.first_info == RING_BASE
    assert model.faults.counts[d.FLT_DESC] == 1


def test_fatal_fault_stops_command_processor():
    model = _new_model()
    model.faults.sev[d.FLT_DMA_RD] = d.SEV_FATAL
    model.axi_error(0x9000, 0x9001, "slverr", "read")
    _run_jobs(model, _job(1, [d.dma(1, 0, "rd", 0x9000, 0, 8)]))
    _run_jobs(model, _job(2, []), ring=1)
    assert model.faults.fatal and model.records == []
    assert model.rings[0].state == d.RING_ST_HALTED
    assert model.rings[1].pending() == 2
    assert model.reg_read(d.REG_STATUS) & 4


def test_semaphore_wait_without_signal():
    model = _new_model()
    _run_jobs(model, _job(1, [d.nop(1, wait=4)]))
    assert model.hung and model.records == []
    model.sw_abort()
    assert not model.hung and model.rings[0].state == d.RING_ST_HALTED
    assert model.faults.first_src == d.FLT_SW_ABORT
    other = _new_model()
    _run_jobs(other, [d.job_begin(1, deadline=1000), d.nop(1, wait=4), d.job_end(1, REC_BASE)])
    assert other.faults.first_src == d.FLT_DEADLINE and other.records == []
    assert other.faults.first_info == 0  # DEADLINE carries no info


def test_semaphore_overflow_and_fence_hang():
    model = _new_model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    _run_jobs(model, _job(1, [d.nop(1, signal=2)] * 256), size=300)
    # The 256th signal saturates: the job status takes DESC_ERR and a DESC
    # event carries the mask of the overflowed semaphore (command processor
    # unit page, "Semaphores"); the NOP itself completed.
    assert _record(model, REC_BASE) == (1, d.ST_DESC_ERR)
    assert [x.status for x in model.log if x.op == "NOP"] == [d.ST_OK] * 256
    assert [(e.src, e.job, e.info) for e in model.faults.events] == [(d.FLT_DESC, 1, 1 << 2)]
    # A wait nothing older satisfies stops the job at the next fence.
    model = _new_model()
    model.write(0x4000, bytes([5]) * 8)
    _run_jobs(model, _job(2, [d.nop(2, wait=1), d.fence(2), d.dma(2, 0, "rd", 0x4000, 0, 8)]))
    assert model.hung and model.spad_read(0, 8) == bytes(8)
    assert "DMA" not in [x.op for x in model.log]


def test_semaphores_out_of_ring_order_match():
    """A wait satisfied by a younger command's signal (another engine) is a
    correct program: the model gives the same result as ring order."""
    model = _new_model()
    model.write(0x4000, bytes(range(64)))
    body = [
        d.dma(1, 1, "wr", 0x5000, 0x200, 64, wait=0),
        d.dma(1, 0, "rd", 0x4000, 0x200, 64, signal=0),
    ]
    _run_jobs(model, _job(1, body))
    assert _record(model, REC_BASE) == (1, d.ST_OK)
    assert model.spad_read(0x200, 64) == bytes(range(64))
    # The write waited for the read's signal, so it stored the data read.
    assert model.read(0x5000, 64) == bytes(range(64)) and model.mem_care(0x5000, 0x5040).all()
    assert [x.op for x in model.log] == ["JOB_BEGIN", "DMA", "DMA", "JOB_END"]
    assert [x.index for x in model.log] == [0, 2, 1, 3]
    assert model.rings[0].cons == 4


def _ev(model):
    return [(e.src, e.job, e.info) for e in model.faults.events]


def test_sw_abort_without_job_carries_last_job_id():
    """Command processor unit page, "Fault events": with no job active the
    job controller's events carry the last job's id (``cp_job_id``, 0 after
    reset); a software abort without a job halts no ring."""
    model = _new_model()
    model.sw_abort()
    assert _ev(model) == [(d.FLT_SW_ABORT, 0, 0)]
    _run_jobs(model, _job(0x21, []))
    status = model.reg_read(d.REG_STATUS)
    assert (status >> 8) & 0xFF == 0x21 and not (status >> 16) & 1
    model.reg_write(d.REG_CTRL, 3)  # enable and abort
    assert _ev(model)[-1] == (d.FLT_SW_ABORT, 0x21, 0)
    assert model.rings[0].state == d.RING_ST_IDLE and [r.job for r in model.records] == [0x21]
    # An aborted job is the last job too; a fetch error outside a job (the
    # job controller raises FETCH) carries it as well.
    model.abort_job(0x22)
    _run_jobs(model, _job(0x22, []))
    model.sw_abort()
    assert _ev(model)[-2:] == [(d.FLT_DEADLINE, 0x22, 0), (d.FLT_SW_ABORT, 0x22, 0)]
    model.restart(0)
    model.axi_error(RING_BASE + 0x20000, RING_BASE + 0x20040, "slverr", "read")
    _run_jobs(model, [d.nop(0x55)], ring=1, base=RING_BASE + 0x10000)
    assert model.faults.events[-1].src == d.FLT_FETCH and model.faults.events[-1].job == 0x22


def test_cmdq_parity_info_is_descriptor_address():
    """Fault sources, info table: CMDQ_PARITY carries the descriptor address
    (RING_BASE + 64 * index) and the running job's id; the entry is not
    executed and the job aborts whatever the severity."""
    for sev in (d.SEV_ABORT, d.SEV_LOG):
        model = _new_model()
        model.faults.sev[d.FLT_CMDQ_PARITY] = sev
        model.write(0x4000, bytes(range(32)))
        body = [d.dma(0x31, 0, "rd", 0x4000, 0x100, 32), d.nop(0x31, signal=1),
                d.dma(0x31, 1, "rd", 0x4000, 0x200, 32)]
        view = d.Ring(RING_BASE, 16)
        model.setup_ring(0, RING_BASE, 16)
        model.cmdq_parity(0, 2)  # the NOP
        model.doorbell(0, view.push(model, _job(0x31, body)))
        model.run()
        assert _ev(model) == [(d.FLT_CMDQ_PARITY, 0x31, RING_BASE + 2 * 64)]
        assert model.faults.first_info == RING_BASE + 128 and model.records == []
        assert model.rings[0].state == d.RING_ST_HALTED
        assert model.rings[0].cons == model.rings[0].prod
        assert not model.spad_care(0x100, 0x120).any() and not model.spad_care(0x200, 0x220).any()
        assert "NOP" not in [x.op for x in model.log]
    # Outside a job: the descriptor's JOB field, the entry's ring halts.
    model = _new_model()
    view = d.Ring(RING_BASE, 16)
    model.setup_ring(0, RING_BASE, 16)
    model.cmdq_parity(0, 0)
    model.doorbell(0, view.push(model, _job(0x41, [])))
    model.run()
    assert _ev(model) == [(d.FLT_CMDQ_PARITY, 0x41, RING_BASE)]
    assert model.rings[0].state == d.RING_ST_HALTED and model.records == []
    # abort_job cannot know which entry was hit: its info is not specified
    # unless the test gives it.
    model = _new_model()
    model.abort_job(0x51, src=d.FLT_CMDQ_PARITY)
    model.abort_job(0x52, src=d.FLT_CMDQ_PARITY, info=0x1234_5640)
    _run_jobs(model, _job(0x51, []) + _job(0x52, []))
    model.restart(0)
    model.run()
    events = model.faults.events
    assert [(e.src, e.job, e.info_specified) for e in events] == [
        (d.FLT_CMDQ_PARITY, 0x51, False)]
    _run_jobs(model, _job(0x52, []))
    assert (events[-1].job, events[-1].info, events[-1].info_specified) == (
        0x52, 0x1234_5640, True)
    # A test that knows the entry sets the info, which makes it specified.
    events[0].info = RING_BASE + 64
    assert events[0].info_specified


def test_engine_descriptor_error_info():
    """Fault sources, info table: a DMA's DESC event carries its MEM field,
    the operand sequencer's the vector of failed checks, the vector unit's
    its opcode (the queue slot is not modelled); in a configuration without
    the attention sequencer an ATTN's event is the command processor's (the
    descriptor address)."""
    model = _new_model(dataclasses.replace(nh_model.ModelConfig.smallcell(mem_size=4 << 20),
                                           attn_engine=False))
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    body = [
        d.dma(1, 2, "rd", 0x12_3456_789A, 0, 0),  # zero ROW_BYTES
        d.matmul(1, 4, 8, 16, 24, 0, 1, 1, 8, 8, 8, in_fmt=15),  # align, zero M, IN_FMT 15
        d.conv(1, 0, 8, 16, 24, n=2, cin=16, batch=1, oh=1, ow=1, kh=1, kw=1, a_stride=8,
               b_stride=8, c_stride=8, img_stride=8, c_pitch=8, in_fmt=6),  # pitch, IN_FMT 6
        d.dwconv(1, 0, 8, 16, 24, ch=2, batch=1, oh=1, ow=1, kh=1, kw=1, a_stride=8,
                 b_stride=8, c_stride=8, img_stride=8, c_pitch=8, n=3),  # N differs from C
        d.opcode_only(d.OP_VEC, 1),
        d.opcode_only(d.OP_ATTN, 1),
    ]
    _run_jobs(model, _job(1, body))
    events = model.faults.events
    assert [e.info for e in events[:4]] == [
        0x12_3456_789A,
        nh_checks.CHK_ALIGN | nh_checks.CHK_ZERO | nh_checks.CHK_IN_FMT,
        nh_checks.CHK_PITCH | nh_checks.CHK_IN_FMT,
        nh_checks.CHK_DW_N,
    ]
    assert (events[4].info, events[4].info_specified) == (d.OP_VEC, False)
    assert (events[5].info, events[5].info_specified) == (RING_BASE + 6 * 64, True)
    assert _record(model, REC_BASE) == (1, d.ST_DESC_ERR)


def test_semaphore_overflow_info_is_mask():
    """Command processor unit page, "Semaphores": an overflow raises a DESC
    event with the mask of the overflowed semaphores; at the default
    severity it aborts the job."""
    model = _new_model()
    _run_jobs(model, _job(9, [d.nop(9, signal=5)] * 256), size=300)
    assert _ev(model) == [(d.FLT_DESC, 9, 1 << 5)] and model.records == []
    assert model.rings[0].state == d.RING_ST_HALTED
    # A failing command that overflows: its own event, then the overflow.
    model = _new_model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    model.faults.sev[d.FLT_DMA_RD] = d.SEV_LOG
    model.axi_error(0x9000, 0x9001, "slverr", "read")
    body = [d.nop(9, signal=15)] * 255 + [d.dma(9, 0, "rd", 0x9000, 0, 8, signal=15)]
    _run_jobs(model, _job(9, body), size=300)
    assert _ev(model) == [(d.FLT_DMA_RD, 9, 0x9000), (d.FLT_DESC, 9, 1 << 15)]
    assert _record(model, REC_BASE) == (9, d.ST_AXI_SLVERR)


_CTRL_BAD = {
    "nop_irq": ([], d.nop(1, irq=True)),
    "fence_irq": ([], d.fence(1, irq=True)),
    "nop_kl": ([], d.nop(1, kl=3)),
    "fence_kl": ([], d.fence(1, kl=0)),
    "nop_w1": ([], d.raw([d.OP_NOP | (1 << 8), 1 << 31])),  # any bit of w1
    "end_signal": ([], d.job_end(1, REC_BASE, signal=2)),
    # A static error takes no semaphore: nothing signals 2, the JOB_END does
    # not wait for it.
    "end_wait": ([], d.job_end(1, REC_BASE, wait=2)),
    "end_kl": ([], d.job_end(1, REC_BASE, kl=1)),
    "end_rec_lo": ([], d.job_end(1, REC_BASE + 8)),  # record address bits 3:0
    "end_rec_hi": ([], d.job_end(1, 1 << 40)),  # record address bits 63:40
}


@pytest.mark.parametrize("case", sorted(_CTRL_BAD))
def test_ctrl_static_checks(case):
    """Command processor unit page, "CTRL commands and jobs": IRQ_EN except
    on JOB_END, any bit of w1, WAIT_EN or SIG_EN on JOB_END and the record
    address's reserved bits are descriptor errors; at the default severity
    they abort the job, at log severity a bad JOB_END ends the job without a
    record."""
    prefix, bad = _CTRL_BAD[case]
    is_end = bad[0] == d.OP_JOB_END
    body = prefix + [bad]
    descs = [d.job_begin(1)] + body if is_end else _job(1, body)
    addr = RING_BASE + 64 * len(body)
    model = _new_model()
    _run_jobs(model, descs)
    assert model.records == [] and _ev(model) == [(d.FLT_DESC, 1, addr)]
    assert model.rings[0].state == d.RING_ST_HALTED
    model = _new_model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    _run_jobs(model, descs + _job(2, [], REC_BASE + 0x40))
    expect = [(2, d.ST_OK)] if is_end else [(1, d.ST_DESC_ERR), (2, d.ST_OK)]
    assert [(r.job, r.status) for r in model.records] == expect
    assert model.rings[0].state == d.RING_ST_IDLE and model.job is None
    # A keep-list slot on a DMA is not a CTRL field: accepted.
    model = _new_model()
    _run_jobs(model, _job(3, [d.dma(3, 0, "rd", 0x4000, 0, 8, kl=3)]))
    assert _record(model, REC_BASE) == (3, d.ST_OK) and _ev(model) == []


_JB_BAD = {
    "irq": d.job_begin(1, irq=True),
    "kl": d.job_begin(1, kl=2),
    "wait": d.job_begin(1, wait=1),
    "signal": d.job_begin(1, signal=1),
    "w3": d.raw([d.OP_JOB_BEGIN | (1 << 8), 0, 0, 5]),
}


@pytest.mark.parametrize("case", sorted(_JB_BAD))
def test_job_begin_static_error_starts_no_job(case):
    """A JOB_BEGIN that fails its static check completes with DESC_ERR in the
    issue stage and starts no job: it and the rest of its job are
    descriptors outside a job (recorded with their own JOB field, nothing
    aborted)."""
    model = _new_model()
    bad = _JB_BAD[case]
    tail = [d.nop(1), d.job_end(1, REC_BASE)] + _job(2, [], REC_BASE + 0x40)
    _run_jobs(model, [bad] + tail)
    # With WAIT_EN too: a static error does not wait (no count after reset).
    assert not model.hung
    assert _ev(model) == [(d.FLT_DESC, 1, RING_BASE + 64 * i) for i in range(3)]
    assert [r.job for r in model.records] == [2]
    assert model.rings[0].state == d.RING_ST_IDLE
    assert (model.reg_read(d.REG_STATUS) >> 8) & 0xFF == 2


def test_ring_state_is_register_view():
    """RING_STATE (command processor unit page, "Rings, fetch and wrap"):
    running while the enabled ring has pending descriptors or a job of the
    ring runs, halted after an abort until the restart, idle otherwise."""
    model = _new_model()
    view0 = d.Ring(RING_BASE, 16)
    view1 = d.Ring(RING_BASE + 0x10000, 16)
    model.setup_ring(0, view0.base, 16)
    model.setup_ring(1, view1.base, 16)
    assert [r.state for r in model.rings] == [d.RING_ST_IDLE] * 2
    # Ring 0's job waits for its JOB_END; ring 1 has a whole job pending.
    model.doorbell(0, view0.push(model, [d.job_begin(1), d.nop(1)]))
    model.doorbell(1, view1.push(model, _job(2, [])))
    model.run()
    assert model.job is not None and model.rings[0].pending() == 0
    assert [r.state for r in model.rings] == [d.RING_ST_RUNNING] * 2
    state1 = d.REG_RING0 + d.REG_RING_STRIDE + d.RING_STATE
    assert model.reg_read(state1) == d.RING_ST_RUNNING
    model.rings[1].enable = False  # disabled: idle although descriptors are pending
    assert model.rings[1].state == d.RING_ST_IDLE
    model.rings[1].enable = True
    # A fatal fault: ring 0 halts, ring 1 keeps its pending job and stays
    # running (enabled, RING_CONS differs from RING_PROD).
    model.faults.sev[d.FLT_SW_ABORT] = d.SEV_FATAL
    model.sw_abort()
    model.run()
    assert model.faults.fatal and model.rings[1].pending() == 2
    assert [r.state for r in model.rings] == [d.RING_ST_HALTED, d.RING_ST_RUNNING]
    model.restart(0)
    assert model.rings[0].state == d.RING_ST_IDLE


def test_wait_overtaken_by_signal_within_queue():
    """A wait whose signal is younger holds only its own engine: younger
    commands of other engines issue, up to the 16 queue entries (a signal
    among the 15 descriptors after the waiter)."""
    model = _new_model()
    model.write(0x4000, bytes(range(64)))
    body = [d.dma(1, 1, "wr", 0x5000, 0x200, 64, wait=0)]
    body += [d.nop(1) for _ in range(14)]
    body += [d.dma(1, 0, "rd", 0x4000, 0x200, 64, signal=0)]
    _run_jobs(model, _job(1, body), size=32)
    assert not model.hung and _ev(model) == []
    assert _record(model, REC_BASE) == (1, d.ST_OK)
    assert model.read(0x5000, 64) == bytes(range(64))
    assert model.rings[0].cons == model.rings[0].prod


@pytest.mark.parametrize("body", [
    # In order per engine: the signal on the same channel never issues.
    [d.dma(1, 0, "wr", 0x5000, 0x200, 8, wait=0), d.dma(1, 0, "rd", 0x4000, 0x200, 8, signal=0)],
    # CTRL commands issue in order too.
    [d.nop(1, wait=0), d.nop(1, signal=0)],
    # A FENCE waits for the wait; its signal is behind the fence.
    [d.dma(1, 1, "wr", 0x5000, 0x200, 8, wait=0), d.fence(1),
     d.dma(1, 0, "rd", 0x4000, 0x200, 8, signal=0)],
    # The FENCE flag likewise.
    [d.dma(1, 1, "wr", 0x5000, 0x200, 8, wait=0),
     d.dma(1, 0, "rd", 0x4000, 0x200, 8, signal=0, fence=True)],
])
def test_wait_that_cannot_be_overtaken_hangs(body):
    model = _new_model()
    _run_jobs(model, _job(1, body))
    assert model.hung and model.records == [] and model.rings[0].cons == 1
    assert model.read(0x5000, 8) == bytes(8)
    model.sw_abort()
    assert model.rings[0].state == d.RING_ST_HALTED
    assert model.faults.events[-1].src == d.FLT_SW_ABORT
    # With a deadline the hang is a deadline fault.
    model = _new_model()
    _run_jobs(model, [d.job_begin(1, deadline=500)] + body + [d.job_end(1, REC_BASE)])
    assert model.faults.first_src == d.FLT_DEADLINE and not model.hung
    assert model.rings[0].state == d.RING_ST_HALTED


# Static errors and semaphores (command processor unit page, "Semaphores"):
# a descriptor with a nonzero static status takes no semaphore; it does not
# wait for WAIT_SEM and with SIG_EN signals at its completion.
_STATIC_WAIT = {
    "unknown_opcode": d.opcode_only(0x7E, 1, wait=5),
    "dma_header_bit": d.raw([d.words_of(d.dma(1, 0, "rd", 0x4000, 0x300, 8, wait=5))[0]
                             | 1 << 28] + d.words_of(d.dma(1, 0, "rd", 0x4000, 0x300, 8))[1:]),
    "dma_w1_bit": d.raw(d.words_of(d.dma(1, 0, "rd", 0x4000, 0x300, 8, wait=5))[:1] + [1 << 7]
                        + d.words_of(d.dma(1, 0, "rd", 0x4000, 0x300, 8))[2:]),
    "nop_irq": d.nop(1, irq=True, wait=5),
    "fence_irq": d.fence(1, irq=True, wait=5),
    "nop_body": d.raw(d.words_of(d.nop(1, wait=5))[:2] + [0, 0, 1]),
}


def test_static_error_boundary_input_does_not_wait():
    """JOB_BEGIN with WAIT_EN on semaphore 3 (nothing signals it), NOP,
    JOB_END: the JOB_BEGIN completes with DESC_ERR and starts no job, the
    NOP and the JOB_END complete with DESC_ERR outside a job; each raises a
    DESC event with its JOB field and descriptor address; RING_CONS passes
    them and the next job runs."""
    for sev in (d.SEV_ABORT, d.SEV_LOG):
        model = _new_model()
        model.faults.sev[d.FLT_DESC] = sev
        descs = [d.job_begin(0xF4, wait=3), d.nop(0xF4), d.job_end(0xF4, REC_BASE)]
        _run_jobs(model, descs + _job(0xF6, [], REC_BASE + 0x40))
        assert not model.hung and model.job is None
        assert _ev(model) == [(d.FLT_DESC, 0xF4, RING_BASE + 64 * i) for i in range(3)]
        assert [(x.op, x.status) for x in model.log[:3]] == [
            ("JOB_BEGIN", d.ST_DESC_ERR), ("NOP", d.ST_DESC_ERR), ("JOB_END", d.ST_DESC_ERR)]
        assert [(r.job, r.status) for r in model.records] == [(0xF6, d.ST_OK)]
        assert model.rings[0].cons == 5 and model.rings[0].state == d.RING_ST_IDLE
        assert model.sems == [0] * 16


def test_outside_job_wait_takes_no_semaphore():
    """Descriptors outside a job take no semaphore (command processor unit
    page, "Semaphores"): a DMA, a NOP and a MATMUL with WAIT_EN on
    semaphores nothing signals, before a JOB_BEGIN, on either ring, at
    either DESC severity, complete at once with DESC_ERR and a DESC event
    (their JOB field, their descriptor address); nothing waits, nothing is
    aborted, the ring passes them and the next job writes its record."""
    outside = [d.dma(0x49, 0, "wr", 0x8000, 0x100, 64, wait=2),
               d.nop(0x49, wait=9),
               d.matmul(0x49, 0x0, 0x400, 0x800, 0xC00, 4, 4, 8, 8, 8, 8, wait=15)]
    for ring in (0, 1):
        for sev in (d.SEV_ABORT, d.SEV_LOG):
            model = _new_model()
            model.faults.sev[d.FLT_DESC] = sev
            view = _run_jobs(model, outside + _job(0x4A, [d.nop(0x4A)]), ring=ring)
            assert not model.hung and model.job is None
            assert _ev(model) == [(d.FLT_DESC, 0x49, view.base + 64 * i) for i in range(3)]
            assert [(r.job, r.status) for r in model.records] == [(0x4A, d.ST_OK)]
            assert model.rings[ring].cons == 6
            assert model.rings[ring].state == d.RING_ST_IDLE
            assert model.sems == [0] * 16


@pytest.mark.parametrize("case", sorted(_STATIC_WAIT))
def test_static_error_in_job_takes_no_semaphore(case):
    """Inside a job at log severity a static error with WAIT_EN completes
    with DESC_ERR and a DESC event (its descriptor address) without waiting
    and without taking the count: the one count of semaphore 5 is left for
    the write that waits after it."""
    model = _new_model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    model.write(0x4000, bytes(range(1, 33)))
    body = [d.dma(1, 0, "rd", 0x4000, 0x100, 32, signal=5), _STATIC_WAIT[case],
            d.dma(1, 1, "wr", 0x5000, 0x100, 32, wait=5)]
    _run_jobs(model, _job(1, body))
    assert not model.hung and _ev(model) == [(d.FLT_DESC, 1, RING_BASE + 2 * 64)]
    assert _record(model, REC_BASE) == (1, d.ST_DESC_ERR)
    assert model.read(0x5000, 32) == bytes(range(1, 33))
    # With nothing signalling semaphore 5 it still does not wait.
    model = _new_model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    _run_jobs(model, _job(1, [_STATIC_WAIT[case]]))
    assert not model.hung and _record(model, REC_BASE) == (1, d.ST_DESC_ERR)
    # At the default severity it aborts the job instead of waiting.
    model = _new_model()
    _run_jobs(model, _job(1, [_STATIC_WAIT[case]]))
    assert not model.hung and model.records == []
    assert _ev(model) == [(d.FLT_DESC, 1, RING_BASE + 64)]
    assert model.rings[0].state == d.RING_ST_HALTED


def test_static_error_signals_and_is_classed_ctrl():
    """A static error with SIG_EN signals at its completion, which lets a
    younger waiter issue; a DMA opcode with a static error is classed CTRL,
    so it is not held in order behind an older DMA0 command that waits for
    its signal."""
    model = _new_model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    model.write(0x4000, bytes(range(64)))
    bad_dma = d.words_of(d.dma(1, 0, "rd", 0x4000, 0x200, 64, signal=6))
    bad_dma[0] |= 1 << 29
    body = [d.dma(1, 0, "rd", 0x4000, 0x200, 64),
            d.dma(1, 0, "wr", 0x5000, 0x200, 64, wait=6),
            d.raw(bad_dma),
            d.opcode_only(0x7D, 1, wait=9, signal=7),
            d.dma(1, 1, "wr", 0x6000, 0x200, 64, wait=7)]
    _run_jobs(model, _job(1, body))
    assert not model.hung
    assert _ev(model) == [(d.FLT_DESC, 1, RING_BASE + 3 * 64), (d.FLT_DESC, 1, RING_BASE + 4 * 64)]
    assert _record(model, REC_BASE) == (1, d.ST_DESC_ERR)
    assert model.read(0x5000, 64) == bytes(range(64)) == model.read(0x6000, 64)
    assert [x.index for x in model.log if x.op == "DMA"][:3] == [1, 3, 2]


# Wait distance (command processor unit page, "Semaphores"; descriptors,
# WAIT_EN): the signal of a waiter must come from an older command or one of
# the 15 descriptors after it; otherwise the full queue window with nothing
# to issue ends the wait: the head completes with DESC_ERR and a DESC event
# with its descriptor address.


def _distance_job(distance, job=0xF5, rec=REC_BASE, waiter_signal=None):
    """The wait-distance input: DMA0 write waiting on semaphore 7, NOPs, and
    the DMA1 read signalling 7 ``distance`` descriptors after the waiter."""
    body = [d.dma(job, 0, "wr", 0x5000, 0x100, 64, wait=7, signal=waiter_signal)]
    body += [d.nop(job) for _ in range(distance - 1)]
    body += [d.dma(job, 1, "rd", 0x4000, 0x100, 64, signal=7)]
    return _job(job, body, rec)


@pytest.mark.parametrize("distance", [1, 15, 16, 24])
def test_wait_distance(distance):
    """Distances up to 15 complete OK; from 16 on, at the default severity
    the job aborts with the DESC capture naming the waiting DMA (ring index
    1) and the ring halts; at log severity the waiting DMA completes with
    DESC_ERR without moving data, the signaller runs and the record has
    status DESC_ERR."""
    waiter = RING_BASE + 64
    for sev in (d.SEV_ABORT, d.SEV_LOG):
        model = _new_model()
        model.faults.sev[d.FLT_DESC] = sev
        model.write(0x4000, bytes(range(64)))
        model.write(0x5000, bytes([0xEE]) * 64)
        view = _run_jobs(model, _distance_job(distance))
        assert not model.hung and model.job is None
        if distance <= 15:
            assert _ev(model) == [] and _record(model, REC_BASE) == (0xF5, d.ST_OK)
            assert model.read(0x5000, 64) == bytes(range(64))
            continue
        assert _ev(model) == [(d.FLT_DESC, 0xF5, waiter)]
        assert (model.faults.first_src, model.faults.first_info) == (d.FLT_DESC, waiter)
        if sev == d.SEV_ABORT:
            assert model.records == [] and model.rings[0].state == d.RING_ST_HALTED
            assert model.rings[0].cons == view.prod
            continue
        assert _record(model, REC_BASE) == (0xF5, d.ST_DESC_ERR)
        assert [x.status for x in model.log if x.op == "DMA"] == [d.ST_DESC_ERR, d.ST_OK]
        assert model.read(0x5000, 64) == bytes([0xEE]) * 64
        assert model.mem_care(0x5000, 0x5040).all()
        assert model.spad_read(0x100, 64) == bytes(range(64))
        assert model.rings[0].cons == view.prod and model.rings[0].state == d.RING_ST_IDLE


def test_wait_distance_failed_waiter_signals():
    """The waiter that completes with DESC_ERR signals with SIG_EN, so a
    later command waiting on that signal runs; two such waiters each fail
    in turn as they reach the queue head."""
    model = _new_model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    model.write(0x4000, bytes(range(64)))
    descs = _distance_job(16, waiter_signal=8)
    descs = descs[:-1] + [d.dma(0xF5, 2, "wr", 0x6000, 0x100, 64, wait=8)] + descs[-1:]
    _run_jobs(model, descs)
    assert model.read(0x6000, 64) == bytes(range(64))
    assert _ev(model) == [(d.FLT_DESC, 0xF5, RING_BASE + 64)]
    assert _record(model, REC_BASE) == (0xF5, d.ST_DESC_ERR)
    model = _new_model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    body = [d.nop(3, wait=1), d.dma(3, 0, "wr", 0x5000, 0x100, 8, wait=2)]
    body += [d.dma(3, 1, "rd", 0x4000, 0x100, 8) for _ in range(20)]
    _run_jobs(model, _job(3, body))
    assert _ev(model) == [(d.FLT_DESC, 3, RING_BASE + 64), (d.FLT_DESC, 3, RING_BASE + 128)]
    assert _record(model, REC_BASE) == (3, d.ST_DESC_ERR) and not model.hung


def test_wait_window_counts_next_jobs():
    """Behind a fetched JOB_END the fetch takes the next jobs' descriptors
    (which wait behind it): a waiter with nothing to signal it is ended once
    they fill the window, and stays waiting while they do not."""
    for tail, full in ((12, True), (11, False)):
        model = _new_model()
        model.faults.sev[d.FLT_DESC] = d.SEV_LOG
        descs = _job(1, [d.nop(1, wait=2)])
        descs += _job(2, [d.nop(2) for _ in range(tail)], REC_BASE + 0x40)
        _run_jobs(model, descs)
        # Queue: the waiter, JOB_END, then JOB_BEGIN, NOPs and JOB_END of job 2.
        assert model.hung != full
        if full:
            assert _ev(model) == [(d.FLT_DESC, 1, RING_BASE + 64)]
            assert [(r.job, r.status) for r in model.records] == [(1, d.ST_DESC_ERR), (2, d.ST_OK)]
        else:
            assert _ev(model) == [] and model.records == []
            # A job on ring 1 fills the window once it is there.
            _run_jobs(model, _job(3, []), ring=1)
            assert _ev(model) == [(d.FLT_DESC, 1, RING_BASE + 64)]
            assert [r.job for r in model.records] == [1, 2, 3]


def test_outside_job_wait_with_queue_room():
    """A NOP waiting outside a job with 14 NOPs behind it (room left in the
    queue) does not wait either: all fifteen complete with DESC_ERR at once
    and the JOB_BEGIN behind them starts its job."""
    model = _new_model()
    descs = [d.nop(4, wait=3)] + [d.nop(4) for _ in range(14)] + [d.job_begin(5)]
    _run_jobs(model, descs)
    assert not model.hung
    assert _ev(model) == [(d.FLT_DESC, 4, RING_BASE + 64 * i) for i in range(15)]
    assert model.rings[0].cons == 16 and model.job is not None


def test_no_wait_behind_a_failed_job_begin():
    """A JOB_BEGIN that failed its static check (WAIT_EN on it) starts no job
    and leaves the fetch at the job boundary: a NOP with WAIT_EN behind it
    is outside a job too and does not wait; both complete with DESC_ERR and
    the job after them runs."""
    model = _new_model()
    descs = [d.job_begin(4, wait=2), d.nop(4, wait=3), d.nop(4)]
    _run_jobs(model, descs + _job(5, [], REC_BASE))
    assert not model.hung
    assert _ev(model) == [(d.FLT_DESC, 4, RING_BASE + 64 * i) for i in range(3)]
    assert [(r.job, r.status) for r in model.records] == [(5, d.ST_OK)]
    assert model.rings[0].cons == 5


def _failed_job_begin(kind, job):
    """A JOB_BEGIN of job ``job`` with one kind of static error."""
    if kind == "wait_en":
        return d.job_begin(job, wait=2)
    if kind == "sig_en":
        return d.job_begin(job, signal=9)
    if kind == "irq_en":
        return d.job_begin(job, irq=True)
    words = d.words_of(d.job_begin(job, deadline=0))
    word, bit = {"w0_bit28": (0, 28), "w0_bit31": (0, 31), "w1_kl_slot": (1, 0),
                 "w1_kl_en": (1, 4), "w1_bit7": (1, 7), "w1_bit31": (1, 31),
                 "w3": (3, 0), "w15": (15, 31)}[kind]
    words[word] |= 1 << bit
    return d.raw(words)


_JB_STATIC_ERRORS = ("w0_bit28", "w0_bit31", "w1_kl_slot", "w1_kl_en", "w1_bit7", "w1_bit31",
                     "irq_en", "wait_en", "sig_en", "w3", "w15")


@pytest.mark.parametrize("kind", _JB_STATIC_ERRORS)
def test_wait_behind_a_failed_job_begin(kind):
    """A JOB_BEGIN that fails its static check starts no job and leaves the
    fetch at the job boundary: the descriptors behind it up to the next
    JOB_BEGIN that passes are outside a job, so a NOP and a DMA with WAIT_EN
    there take no semaphore (on either ring); with the JOB_END after them
    all complete at once with DESC_ERR and a DESC event (JOB field,
    descriptor address), nothing is aborted, and the next job runs."""
    for ring in (0, 1):
        model = _new_model()
        descs = [_failed_job_begin(kind, 4), d.nop(4, wait=3),
                 d.dma(4, 1, "wr", 0x8000, 0x100, 64, wait=7), d.job_end(4, REC_BASE)]
        view = _run_jobs(model, descs + _job(5, [d.nop(5)], REC_BASE + 0x40), ring=ring)
        assert not model.hung and model.job is None
        assert _ev(model) == [(d.FLT_DESC, 4, view.base + 64 * i) for i in range(4)]
        assert [(r.job, r.status) for r in model.records] == [(5, d.ST_OK)]
        assert model.rings[ring].cons == 7 and model.rings[ring].state == d.RING_ST_IDLE
        assert model.mem_care(0x8000, 0x8040).all()


def test_ring0_taken_behind_a_failed_job_begin_on_ring1():
    """A JOB_BEGIN on ring 1 that fails its static check leaves the fetch at
    the job boundary with nothing more on ring 1: a job then put on ring 0
    runs (ring 0 is taken first at the boundary), and ring 1's JOB_END and
    job added later complete as outside descriptors and a job."""
    model = _new_model()
    ring1 = _run_jobs(model, [d.job_begin(6, wait=1), d.nop(6, wait=3)], ring=1)
    assert not model.hung and model.rings[1].cons == 2
    _run_jobs(model, _job(7, [d.nop(7, signal=2), d.nop(7, wait=2)]), ring=0)
    assert [(r.job, r.status, r.ring) for r in model.records] == [(7, d.ST_OK, 0)]
    model.doorbell(1, ring1.push(model, [d.job_end(6, REC_BASE + 0x80)]
                                 + _job(8, [], REC_BASE + 0x40)))
    model.run()
    assert _ev(model) == [(d.FLT_DESC, 6, ring1.base + 64 * i) for i in (0, 1, 2)]
    assert [(r.job, r.ring) for r in model.records] == [(7, 0), (8, 1)]


def test_wait_window_behind_a_failed_job_begin():
    """Behind a JOB_END the fetch counts a JOB_BEGIN that fails its static
    check as a descriptor outside a job: it stays at the boundary, so with
    ring 0 empty behind it the fetch goes on with ring 1, and ring 1's
    descriptors fill the queue window of a waiter that nothing signals."""
    for tail, full in ((11, True), (10, False)):
        model = _new_model()
        model.faults.sev[d.FLT_DESC] = d.SEV_LOG
        ring1 = d.Ring(RING_BASE + 0x10000, 64)
        model.setup_ring(1, ring1.base, 64)
        _run_jobs(model, _job(1, [d.nop(1, wait=2)]) + [d.job_begin(2, irq=True)])
        # Queue: the waiter, JOB_END and the failed JOB_BEGIN: 13 left.
        assert model.hung and _ev(model) == []
        model.doorbell(1, ring1.push(model, _job(3, [d.nop(3) for _ in range(tail)],
                                                 REC_BASE + 0x40)))
        model.run()
        assert model.hung != full
        if full:
            assert _ev(model)[:2] == [(d.FLT_DESC, 1, RING_BASE + 64),
                                      (d.FLT_DESC, 2, RING_BASE + 192)]
            assert [(r.job, r.status) for r in model.records] == [(1, d.ST_DESC_ERR),
                                                                   (3, d.ST_OK)]


def test_wait_hang_with_deadline_below_full_window():
    """A wait nothing signals with room left in the window is not ended by
    the command processor: the deadline ends it (or software)."""
    model = _new_model()
    _run_jobs(model, [d.job_begin(1, deadline=800), d.nop(1, wait=0)]
              + [d.nop(1) for _ in range(10)] + [d.job_end(1, REC_BASE)])
    assert _ev(model) == [(d.FLT_DEADLINE, 1, 0)] and model.records == []


def test_abort_job_marks_whole_job():
    model = _new_model()
    model.abort_job(4)
    model.write(0x4000, bytes([1]) * 32)
    descs = [d.job_begin(4, deadline=77), d.dma(4, 0, "rd", 0x4000, 0x40, 32)]
    _run_jobs(model, descs + [d.job_end(4, REC_BASE)] + _job(5, [], REC_BASE + 16))
    assert model.records == [] and model.faults.first_src == d.FLT_DEADLINE
    assert model.faults.first_info == 0  # DEADLINE carries no info
    assert not model.spad_care(0x40, 0x60).any() and model.spad_care(0x60, 0x1000).all()


def test_record_write_error():
    model = _new_model(nh_model.ModelConfig.macrocell(mem_size=4 << 20))
    rec = REC_BASE + 0x10  # not aligned to the 32-byte beat
    model.axi_error(rec, rec + 16, "slverr", "write")
    _run_jobs(model, _job(6, [], rec))
    assert model.records == [] and model.faults.first_src == d.FLT_CPL_WRITE
    assert model.faults.first_info == rec  # the record address
    assert model.rings[0].state == d.RING_ST_HALTED
    assert not model.mem_care(rec, rec + 16).any()


def test_fetch_error():
    model = _new_model()
    model.axi_error(RING_BASE + 64, RING_BASE + 128, "slverr", "read")
    _run_jobs(model, _job(6, [d.nop(6)]))
    assert model.faults.first_src == d.FLT_FETCH and model.records == []
    assert model.rings[0].state == d.RING_ST_HALTED
    # A fetch error aborts whatever the severity (command processor unit
    # page, "Abort sequence").
    other = _new_model()
    other.faults.sev[d.FLT_FETCH] = d.SEV_LOG
    other.axi_error(RING_BASE + 64, RING_BASE + 128, "slverr", "read")
    _run_jobs(other, _job(6, [d.nop(6)]))
    assert other.records == [] and other.rings[0].state == d.RING_ST_HALTED
    # Outside a job it halts the ring of the failed fetch; the other ring
    # goes on.
    other = _new_model()
    other.axi_error(RING_BASE, RING_BASE + 1, "decerr", "read")
    _run_jobs(other, [d.nop(0)] + _job(7, []))
    _run_jobs(other, _job(8, []), ring=1)
    assert other.faults.first_src == d.FLT_FETCH and [r.job for r in other.records] == [8]
    assert other.rings[0].state == d.RING_ST_HALTED
    assert other.rings[0].cons == other.rings[0].prod


def test_register_view():
    model = _new_model()
    assert model.reg_read(d.REG_ID) == d.ID_VALUE
    assert model.reg_read(d.REG_FLT_SEV0) == d.SEV0_RESET
    assert model.reg_read(d.REG_FLT_SEV1) == d.SEV1_RESET
    assert model.reg_read(d.REG_FLT_MASK) == 0xFFFFFFFF
    assert model.reg_read(d.REG_CFG0) == 4 | (4 << 16)
    ring1 = d.REG_RING0 + d.REG_RING_STRIDE
    assert model.reg_write(ring1 + d.RING_BASE_LO, 0x1234_5678)
    assert model.reg_read(ring1 + d.RING_BASE_LO) == 0x1234_5640
    assert model.reg_read(0xFFC) is None
    model.reg_write(d.REG_FLT_SEV0, 0)
    assert model.faults.sev[d.FLT_DESC] == d.SEV_LOG


# ---------------------------------------------------------------------------
# Lockstep comparator source (Fault sources; command processor page,
# "Lockstep pair"; registers page, "Lockstep comparator self-test")
# ---------------------------------------------------------------------------

LS_INFO = {0: 0x100, 1: 0x201, 2: 0x402, 3: 0x803, 4: 0x1004}  # (1 << (8 + g)) | g


def test_lockstep_source_constants():
    """Source 17, fatal by default; FLT_SEV1 resets to 0x00000009 (SW_ABORT
    abort, LOCKSTEP fatal); the severity reset values of the headers are
    those of the Fault sources table."""
    from model import nh_faults

    assert d.FLT_LOCKSTEP == 17 and d.FAULT_NAMES[17] == "LOCKSTEP"
    assert d.REG_LS_INJ == 0x290 and d.LS_GRP_NUM == 5
    assert d.LS_INFO_GRP_LSB == 0 and d.LS_INFO_MASK_LSB == 8
    assert nh_faults.default_sev_words() == (0x65545555, 0x00000009)
    assert nh_faults.default_sev_words() == (d.SEV0_RESET, d.SEV1_RESET)
    fm = nh_faults.FaultManager()
    assert fm.sev[d.FLT_LOCKSTEP] == d.SEV_FATAL and fm.sev[d.FLT_SW_ABORT] == d.SEV_ABORT
    assert all(fm.sev[src] == d.SEV_LOG for src in range(18, 32))
    for g, info in LS_INFO.items():
        assert nh_faults.lockstep_info(g, 1 << g) == info
    assert nh_faults.lockstep_info(1, 0b11010) == 0x1A01
    for first, mask in ((5, 1 << 5), (2, 0b0001), (2, 0b0110), (0, 0x20 | 1)):
        with pytest.raises(ValueError):
            nh_faults.lockstep_info(first, mask)


def test_lockstep_selftest_sequence_at_log():
    """The registers page's self-test sequence on the model: LS_INJ reads
    0x80000000 after reset; at log severity each group g raises one event
    (source 17, job 0 after reset, info (1 << (8 + g)) | g), FLT_COUNT17
    counts c + g + 1, the capture takes it after FLT_CLEAR, no abort and no
    fatal; a group 5..7 raises nothing; the interrupt follows FLT_MASK."""
    model = _new_model()
    assert model.reg_read(d.REG_LS_INJ) == 0x80000000
    model.reg_write(d.REG_IRQ_MASK, 3)
    model.reg_write(d.REG_FLT_SEV1, model.reg_read(d.REG_FLT_SEV1) & ~0xC)
    assert model.faults.sev[d.FLT_LOCKSTEP] == d.SEV_LOG
    count = d.REG_FLT_COUNT0 + 4 * 17
    for g in range(5):
        model.reg_write(d.REG_LS_INJ, (g << 8) | 1)
        assert model.reg_read(d.REG_LS_INJ) == 0x80000000 | (g << 8)
        assert model.reg_read(d.REG_FLT_STATUS) == 1 << 17
        assert model.reg_read(d.REG_FLT_FIRST_SRC) == 0x80000011
        assert model.reg_read(d.REG_FLT_FIRST_JOB) == 0
        assert model.reg_read(d.REG_FLT_FIRST_LO) == LS_INFO[g]
        assert model.reg_read(d.REG_FLT_FIRST_HI) == 0
        assert model.reg_read(count) == g + 1
        assert model.irq_fault and not model.faults.fatal
        model.reg_write(d.REG_FLT_STATUS, 1 << 17)
        model.reg_write(d.REG_FLT_CLEAR, 1)
        model.reg_write(d.REG_IRQ_STATUS, 2)
    for g in (5, 6, 7):
        model.reg_write(d.REG_LS_INJ, (g << 8) | 1)
    assert model.reg_read(d.REG_FLT_STATUS) == 0 and model.reg_read(count) == 5
    assert len(model.faults.events) == 5 and not model.irq_fault
    # Masked: recorded and counted, no interrupt.
    model.reg_write(d.REG_FLT_MASK, ~(1 << 17) & 0xFFFFFFFF)
    model.reg_write(d.REG_LS_INJ, (3 << 8) | 1)
    assert model.reg_read(d.REG_FLT_STATUS) == 1 << 17 and model.reg_read(count) == 6
    assert not model.irq_fault
    # A job after the self-test runs normally.
    _run_jobs(model, _job(0x31, []))
    assert _record(model, REC_BASE) == (0x31, d.ST_OK)


def test_lockstep_default_fatal_outside_job():
    """At the reset severity (fatal) an injection with no job running sets
    STATUS.fatal; the event carries the last job's id; the command processor
    then starts no job until reset."""
    model = _new_model()
    _run_jobs(model, _job(0x12, []))
    model.reg_write(d.REG_LS_INJ, (2 << 8) | 1)
    assert _ev(model) == [(d.FLT_LOCKSTEP, 0x12, LS_INFO[2])]
    assert model.faults.fatal and model.reg_read(d.REG_STATUS) & 4
    _run_jobs(model, _job(0x13, [], rec=REC_BASE + 0x100), ring=1)
    assert [r.job for r in model.records] == [0x12]
    model.reset()
    assert not model.faults.fatal and model.reg_read(d.REG_FLT_SEV1) == 0x9


@pytest.mark.parametrize("sev", [d.SEV_LOG, d.SEV_ABORT, d.SEV_FATAL])
def test_lockstep_in_job(sev):
    """An injection while a job runs: the event names the running job; at
    log severity the job completes as without it, at abort severity it
    aborts (ring halted, no record, its writes not determined), at fatal
    severity it aborts and the command processor stops."""
    model = _new_model()
    model.write(0x4000, bytes(range(64)))
    model.faults.sev[d.FLT_LOCKSTEP] = sev
    model.lockstep_in_job(0x44, 4)
    model.lockstep_in_job(0x45, 6)  # a group 5..7: nothing
    _run_jobs(model, _job(0x44, [d.dma(0x44, 0, "rd", 0x4000, 0, 64),
                                 d.dma(0x44, 1, "wr", 0x6000, 0, 64, fence=True)]))
    assert _ev(model) == [(d.FLT_LOCKSTEP, 0x44, LS_INFO[4])]
    assert model.faults.first_job == 0x44
    if sev == d.SEV_LOG:
        assert _record(model, REC_BASE) == (0x44, d.ST_OK)
        assert model.read(0x6000, 64) == bytes(range(64))
        assert model.rings[0].state == d.RING_ST_IDLE
    else:
        assert model.records == [] and model.rings[0].state == d.RING_ST_HALTED
        assert not model.mem_care(0x6000, 0x6040).any()
    assert model.faults.fatal == (sev == d.SEV_FATAL)
    _run_jobs(model, _job(0x45, [], rec=REC_BASE + 0x100), ring=1)
    ran = [r.job for r in model.records]
    assert (0x45 in ran) == (sev != d.SEV_FATAL) and len(model.faults.events) == 1


def test_lockstep_absent_pair():
    """Without the pair (CP_LOCKSTEP 0) LS_INJ reads 0 and an arm raises
    nothing."""
    cfg = dataclasses.replace(nh_model.ModelConfig.smallcell(mem_size=4 << 20), cp_lockstep=False)
    model = _new_model(cfg)
    assert model.reg_read(d.REG_LS_INJ) == 0
    model.reg_write(d.REG_LS_INJ, 0x101)
    assert model.faults.events == [] and not model.faults.fatal


def test_onnx_reference_exact_at_extremes():
    """The onnxruntime reference is exact for the largest differences (every
    product 255 * 255 or -255 * 255) in every signedness combination."""
    k = 1024
    for a_val, a_zp, b_val, b_zp in (
        (np.uint8(255), 0, np.int8(-128), 127),
        (np.int8(127), -128, np.uint8(0), 255),
        (np.uint8(0), 255, np.uint8(255), 0),
        (np.int8(-128), 127, np.int8(127), -128),
    ):
        a = np.full((3, k), a_val)
        b = np.full((k, 2), b_val)
        expect = k * (int(a_val) - a_zp) * (int(b_val) - b_zp)
        got = nh_onnx_ref.matmul_integer(a, b, a_zp, np.array([b_zp] * 2).astype(b.dtype))
        assert (got == expect).all()
        x = np.full((1, 3, 3, k // 8), a_val)
        w = np.full((2, 3, 3, k // 8), b_val)
        got = nh_onnx_ref.conv_integer(x, w, a_zp, np.array([b_zp] * 2).astype(w.dtype))
        assert (got == 9 * (k // 8) * (int(a_val) - a_zp) * (int(b_val) - b_zp)).all()


def test_scoreboard_comparisons():
    model = _new_model()
    model.axi_error(0x9000, 0x9001, "slverr", "read")
    _run_jobs(model, _job(2, [d.dma(2, 0, "rd", 0x9000, 0x100, 16)]))
    assert model.indeterminate_ranges("spad") == [(0x100, 0x110)]
    image = bytearray(model.spad_read(0, 0x200))
    image[0x105] ^= 0xFF  # inside the aborted job's footprint: ignored
    assert model.spad_mismatches(image) == []
    image[0x120] ^= 0xFF
    assert model.spad_mismatches(image) == [(0x120, 0, 0xFF)]
    assert model.mem_mismatches(0x9000, model.read(0x9000, 64)) == []


def test_abort_of_job_longer_than_ring():
    """The footprint of an aborted job includes commands whose ring slots
    were retired and reused by later descriptors of the same job."""
    model = _new_model()
    model.write(0x4000, bytes(range(256)))
    view = d.Ring(RING_BASE, 4)
    model.setup_ring(0, RING_BASE, 4)
    descs = [d.job_begin(3)]
    descs += [d.dma(3, 0, "rd", 0x4000, 0x100 * (j + 1), 32) for j in range(5)]
    descs += [d.dma(3, 0, "rd", 0x90_0000, 0x800, 32), d.job_end(3, REC_BASE)]  # DECERR
    for desc in descs:
        while not view.free():
            model.run()
            view.retire(model.rings[0].cons)
        model.doorbell(0, view.push(model, desc))
    model.run()
    assert model.records == [] and model.faults.first_src == d.FLT_DMA_RD
    for j in range(5):
        lo = 0x100 * (j + 1)
        assert not model.spad_care(lo, lo + 32).any()
        assert model.spad_care(lo + 32, lo + 0x100).all()
    assert not model.spad_care(0x800, 0x820).any()


@pytest.mark.parametrize("seed", range(6))
def test_random_programs_invariants(seed):
    """Random jobs of legal and corrupted descriptors on both rings: every job
    ends with exactly one record or one abort, rings drain, halted rings
    have discarded their pending descriptors."""
    rng = np.random.default_rng(900 + seed)
    model = _new_model()
    model.faults.sev[d.FLT_DESC] = int(rng.integers(0, 2))
    model.write(0, rng.integers(0, 256, 1 << 16).astype(np.uint8).tobytes())
    jobs = {0: [], 1: []}
    for ring in (0, 1):
        descs = []
        for j in range(4):
            job = 16 * ring + j
            body = []
            for _ in range(int(rng.integers(0, 5))):
                choice = int(rng.integers(0, 5))
                if choice == 0:
                    body.append(d.dma(job, 0, "rd", int(rng.integers(0, 60000)),
                                      int(rng.integers(0, 8000)), int(rng.integers(1, 300))))
                elif choice == 1:
                    body.append(d.matmul(job, 0, 0x800, 0x1000, 0x1800, 3, 4, 5, 8, 8, 16))
                elif choice == 2:
                    body.append(d.opcode_only(d.OP_SELECT, job))
                elif choice == 3:
                    words = [int(x) for x in rng.integers(0, 1 << 32, 16, dtype=np.uint64)]
                    # Keep the job id; no wait (nothing would signal it) and
                    # no JOB_END (the job ends with its own).
                    words[0] = (words[0] & ~0x10FF00) | (job << 8)
                    if words[0] & 0xFF == d.OP_JOB_END:
                        words[0] ^= 0x80
                    body.append(d.raw(words))
                else:
                    body.append(d.nop(job, signal=1))
            descs += _job(job, body, REC_BASE + 16 * job)
            jobs[ring].append(job)
        _run_jobs(model, descs, ring=ring, size=128)
    model.run()
    recorded = [r.job for r in model.records]
    aborted = [x.job for x in model.log if x.op == "ABORT"]
    assert len(set(recorded)) == len(recorded) and not set(recorded) & set(aborted)
    for ring in (0, 1):
        regs = model.rings[ring]
        assert regs.cons == regs.prod
        done = [j for j in jobs[ring] if j in recorded or j in aborted]
        if regs.state == d.RING_ST_HALTED:
            assert aborted and done == jobs[ring][:len(done)]
        else:
            assert done == jobs[ring]
        for job in recorded:
            assert _record(model, REC_BASE + 16 * job)[0] == job


def test_undetermined_bytes_propagate_and_clear():
    model = _new_model()
    model.write(0x4000, bytes(range(64)))
    model.axi_error(0x9000, 0x9001, "slverr", "read")
    # Job 1 aborts: spad 0x100..0x140 (its DMA target) is not determined.
    _run_jobs(model, _job(1, [d.dma(1, 0, "rd", 0x4000, 0x100, 64),
                              d.dma(1, 1, "rd", 0x9000, 0x400, 8)]))
    assert not model.spad_care(0x100, 0x140).any()
    model.clear_axi_errors()
    model.restart(0)
    # Job 2 copies part of it out and the record cycle count in: the marks follow the data.
    view = d.Ring(RING_BASE + 0x20000, 32)
    model.setup_ring(1, view.base, 32)
    model.doorbell(1, view.push(model, _job(2, [
        d.dma(2, 0, "wr", 0x6000, 0x120, 16),
        d.dma(2, 1, "rd", REC_BASE + 0x100, 0x600, 16, fence=True),
    ], REC_BASE + 0x100)))
    model.run()
    assert not model.mem_care(0x6000, 0x6010).any() and model.mem_care(0x6010, 0x6100).all()
    # Read before its own JOB_END wrote the record: determined (still zero).
    assert model.spad_care(0x600, 0x610).all() and model.spad_read(0x600, 16) == bytes(16)
    model.doorbell(1, view.push(model, _job(3, [d.dma(3, 1, "rd", REC_BASE + 0x100, 0x700, 16)],
                                            REC_BASE + 0x200)))
    model.run()
    assert model.spad_care(0x700, 0x708).all() and not model.spad_care(0x708, 0x710).any()
    # A determined write clears the marks: the test's own, or a DMA.
    model.spad_write(0x120, bytes(4))
    assert model.spad_care(0x120, 0x124).all() and not model.spad_care(0x124, 0x140).any()
    model.doorbell(1, view.push(model, _job(4, [d.dma(4, 2, "rd", 0x4000, 0x100, 64)],
                                            REC_BASE + 0x300)))
    model.run()
    assert model.spad_care(0x100, 0x140).all()


def test_undetermined_operands_mark_rows_and_columns():
    model = _new_model()
    m, n, k = 4, 3, 8
    model.spad_write(0, bytes(range(m * k)))
    model.spad_write(0x100, bytes(range(n * k)))
    model.spad_write(0x200, d.param_records(1, 1 << 30, 0, 0))
    model._spad_indet[2 * k + 5] = True  # a(2, 5)
    model._spad_indet[0x100 + 1 * k + 3] = True  # b(3, 1)
    _run_jobs(model, _job(1, [d.matmul(1, 0, 0x100, 0x400, 0x200, m, n, k, k, k, 8)]))
    care = model.spad_care(0x400, 0x400 + 8 * m).reshape(m, 8)[:, :n]
    expect = np.ones((m, n), dtype=bool)
    expect[2, :] = False
    expect[:, 1] = False
    assert np.array_equal(care, expect)


def test_accumulator_wraps_modulo_2_32():
    """K = 40000 products of 255 * -255 overflow int32: the sum wraps."""
    k = 40000
    model = _new_model(nh_model.ModelConfig.macrocell(mem_size=4 << 20))
    model.spad_write(0, bytes([255]) * k)
    model.spad_write(0x10000, bytes([0x80]) * k)  # int8 -128
    model.spad_write(0x20000, d.param_records(0, 0, 0, 127))
    _run_jobs(model, _job(1, [d.matmul(1, 0, 0x10000, 0x30000, 0x20000, 1, 1, k, 8, 8, 8,
                                       out_fmt="int32", bias=False)]))
    exact = k * 255 * (-128 - 127)
    wrapped = ((exact + (1 << 31)) % (1 << 32)) - (1 << 31)
    assert exact < -(1 << 31)
    assert struct.unpack("<i", model.spad_read(0x30000, 4))[0] == wrapped


def test_fault_counter_saturates():
    faults = nh_model.FaultManager()
    for _ in range(0x10005):
        faults.event(d.FLT_SPAD_SBE, 0, 0)
    assert faults.counts[d.FLT_SPAD_SBE] == 0xFFFF
    assert faults.first_src == d.FLT_SPAD_SBE and faults.status == 1 << d.FLT_SPAD_SBE


def test_burst_split_configuration_cap():
    """A burst is at most min(MAX_LEN + 1, MAX_BURST_BEATS) beats."""
    M = nh_dma_model
    bursts = M.split_row(0x1000, 2048, 8, 255, max_beats=16)
    assert [b.beats for b in bursts] == [16] * 16
    bursts = M.split_row(0x1000, 2048, 8, 7, max_beats=16)
    assert [b.beats for b in bursts] == [8] * 32
    bursts = M.split_row(0x0FF8, 24, 8, 255, max_beats=16)
    assert [b.beats for b in bursts] == [1, 2]
    assert nh_model.ModelConfig.smallcell().max_burst_beats == 16
    assert nh_model.ModelConfig.macrocell().max_burst_beats == 256
