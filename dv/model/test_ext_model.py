"""Self-tests of the model's attention sub-command extensions (Descriptors,
jobs and numerics: the DMA gather and scatter window and the MATMUL mode
word) against independent NumPy formulations: windowed gathers and scatters
row by row from the format's address formulas, the grouped MATMUL as one
einsum per group, the nibble planes by splitting INT8 A into ``a = 16*a_hi
+ a_lo`` and checking that the high plane's sum (its elements weighed by 16)
plus the low plane's equals the INT8 product, the
transposed output against the plain output's placement, and every
descriptor error of the two formats.

Run: python3 -m pytest -q dv/model/test_ext_model.py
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
DATA = 0x100000
KL_BASE = 0x70000  # slots at the top of the macrocell scratchpad
KL_SHIFT = 10
SA, SB, SC, SP = 0x0000, 0x20000, 0x30000, 0x60000


def new_model():
    model = nh_model.NpuModel(nh_model.ModelConfig.macrocell(mem_size=4 << 20))
    model.reg_write(d.REG_KL_BASE, KL_BASE)
    model.reg_write(d.REG_KL_SHIFT, KL_SHIFT)
    return model


def slot_addr(slot):
    return KL_BASE + (slot << KL_SHIFT)


def run(model, body, job=1):
    """One job in ring 0; returns its completion-record status."""
    view = d.Ring(RING_BASE, 64)
    model.setup_ring(0, view.base, 64)
    model.doorbell(0, view.push(model, [d.job_begin(job)] + list(body) + [d.job_end(job, REC)]))
    model.run()
    rec = [r for r in model.records if r.job == job]
    return rec[-1].status if rec else None


def w(desc, n):
    return struct.unpack_from("<I", desc, 4 * n)[0]


def log_desc(model):
    """DESC faults at log severity, so that a failing command leaves a
    record with its status."""
    sev0 = d.SEV0_RESET & ~(0x3 << (2 * d.FLT_DESC))
    model.reg_write(d.REG_FLT_SEV0, sev0)


# ---------------------------------------------------------------- encoders


def test_extension_fields_sit_where_the_formats_put_them():
    desc = d.dma(1, 0, "rd", 0, 0, 4, gather=True, window=(0x1234, 0xABCD), kl=0,
                 kl_tokens=True)
    assert w(desc, 2) >> 6 & 1 == 1
    assert w(desc, 14) == 0x1234 | (0xABCD << 16) and w(desc, 15) == 0
    assert w(d.dma(1, 0, "rd", 0, 0, 4), 14) == 0
    mm = d.matmul(1, 0, 0, 0, 0, 4, 2, 6, 8, 8, 8, grouped=True, group_k=3, a_plane="lo",
                  c_trans=True)
    assert w(mm, 13) == 1 | (2 << 1) | (1 << 3) | (3 << 16)
    assert w(d.matmul(1, 0, 0, 0, 0, 4, 2, 6, 8, 8, 8, mode_rsvd=0x7F), 13) == 0xFE00
    f = d.decode(mm)
    assert (f["grouped"], f["group_k"], f["a_plane"], f["c_trans"]) == (1, 3, 2, 1)


# ---------------------------------------------------------------- DMA window


def window_case(seed, scatter, heads):
    rng = np.random.default_rng(seed)
    rows = int(rng.integers(1, 60))
    planes = int(rng.integers(1, 5))
    count = int(rng.integers(0, rows + 1))
    idx = np.sort(rng.choice(rows, count, replace=False)).astype(int)
    first = int(rng.integers(0, count + 3))
    num = int(rng.integers(1, count + 4))
    mask = int(rng.integers(0, 1 << planes)) if heads else None
    row_bytes = int(rng.integers(1, 40))
    mem_rs = row_bytes + int(rng.integers(0, 30))
    mem_ps = rows * mem_rs + int(rng.integers(0, 50))
    spad_rs = row_bytes + int(rng.integers(0, 9))
    spad_ps = max(1, num) * spad_rs + int(rng.integers(0, 20))
    return dict(rows=rows, planes=planes, idx=idx, first=first, num=num, mask=mask,
                row_bytes=row_bytes, mem_rs=mem_rs, mem_ps=mem_ps, spad_rs=spad_rs,
                spad_ps=spad_ps, mem=DATA + int(rng.integers(0, 64)),
                spad=int(rng.integers(0, 256)), rng=rng)


@pytest.mark.parametrize("heads", [False, True])
@pytest.mark.parametrize("seed", range(12))
def test_window_gather_row_by_row(seed, heads):
    c = window_case(0x1000 + seed, False, heads)
    model = new_model()
    span = c["planes"] * c["mem_ps"] + c["rows"] * c["mem_rs"]
    src = c["rng"].integers(0, 256, span, dtype=np.uint8)
    model.write(c["mem"], src.tobytes())
    model.spad_write(slot_addr(2), d.keep_slot(c["idx"], c["mask"] or 0))
    before = np.frombuffer(model.spad_read(0, 0x10000), np.uint8).copy()
    status = run(model, [d.dma(1, 0, "rd", c["mem"], c["spad"], c["row_bytes"], rows=c["rows"],
                               planes=c["planes"], mem_rs=c["mem_rs"], mem_ps=c["mem_ps"],
                               spad_rs=c["spad_rs"], spad_ps=c["spad_ps"], gather=True,
                               window=(c["first"], c["num"]), kl=2, kl_tokens=True,
                               kl_heads=heads)])
    assert status == d.ST_OK
    exp = before.copy()
    hi = min(c["first"] + c["num"], len(c["idx"]))
    for z in range(c["planes"]):
        if heads and not c["mask"] >> z & 1:
            continue
        for j in range(c["first"], hi):
            s = c["mem"] - c["mem"] + z * c["mem_ps"] + c["idx"][j] * c["mem_rs"]
            t = c["spad"] + z * c["spad_ps"] + (j - c["first"]) * c["spad_rs"]
            exp[t:t + c["row_bytes"]] = src[s:s + c["row_bytes"]]
    got = np.frombuffer(model.spad_read(0, 0x10000), np.uint8)
    assert np.array_equal(got, exp)


@pytest.mark.parametrize("heads", [False, True])
@pytest.mark.parametrize("seed", range(8))
def test_window_scatter_row_by_row(seed, heads):
    c = window_case(0x2000 + seed, True, heads)
    model = new_model()
    span = c["planes"] * c["mem_ps"] + c["rows"] * c["mem_rs"]
    old = c["rng"].integers(0, 256, span, dtype=np.uint8)
    dense = c["rng"].integers(0, 256, c["planes"] * c["spad_ps"] + 64, dtype=np.uint8)
    model.write(c["mem"], old.tobytes())
    model.spad_write(c["spad"], dense.tobytes())
    model.spad_write(slot_addr(1), d.keep_slot(c["idx"], c["mask"] or 0))
    status = run(model, [d.dma(1, 2, "wr", c["mem"], c["spad"], c["row_bytes"], rows=c["rows"],
                               planes=c["planes"], mem_rs=c["mem_rs"], mem_ps=c["mem_ps"],
                               spad_rs=c["spad_rs"], spad_ps=c["spad_ps"], scatter=True,
                               window=(c["first"], c["num"]), kl=1, kl_tokens=True,
                               kl_heads=heads)])
    assert status == d.ST_OK
    exp = old.copy()
    hi = min(c["first"] + c["num"], len(c["idx"]))
    for z in range(c["planes"]):
        if heads and not c["mask"] >> z & 1:
            continue
        for j in range(c["first"], hi):
            t = z * c["mem_ps"] + c["idx"][j] * c["mem_rs"]
            s = z * c["spad_ps"] + (j - c["first"]) * c["spad_rs"]
            exp[t:t + c["row_bytes"]] = dense[s:s + c["row_bytes"]]
    got = np.frombuffer(model.read(c["mem"], span), np.uint8)
    assert np.array_equal(got, exp)


def _window_status(indices, first, num, rows=40, count=None, raw_words=None):
    model = new_model()
    log_desc(model)
    model.write(DATA, bytes(range(256)) * 16)
    slot = d.keep_slot(indices)
    if count is not None:
        slot = struct.pack("<H", count) + slot[2:]
    model.spad_write(slot_addr(0), slot)
    desc = d.dma(1, 0, "rd", DATA, 0, 4, rows=rows, mem_rs=8, spad_rs=4, gather=True,
                 window=(first, num), kl=0, kl_tokens=True)
    if raw_words is not None:
        words = d.words_of(desc)
        for k, v in raw_words.items():
            words[k] = v
        desc = d.raw(words)
    return run(model, [desc])


def test_window_checks_only_the_moved_entries():
    # Entries before FIRST-1 and after the window are out of order or out
    # of range: they are not moved and not checked.
    assert _window_status([30, 99, 2, 5, 6, 99, 1], 3, 2) == d.ST_OK
    # Entry FIRST-1 is compared with the window's first entry: below it the
    # window is legal, above it or equal to it a descriptor error, as a
    # pair inside the window.
    assert _window_status([30, 1, 5, 6, 99, 1], 2, 2) == d.ST_OK
    assert _window_status([30, 2, 5], 1, 5) == d.ST_DESC_ERR
    assert _window_status([1, 7, 5, 6], 2, 2) == d.ST_DESC_ERR
    assert _window_status([1, 5, 5, 6], 2, 2) == d.ST_DESC_ERR
    # Entry FIRST-1 at or above ROWS is above any legal first entry.
    assert _window_status([1, 45, 5, 6], 2, 2) == d.ST_DESC_ERR
    # An empty window (FIRST at or past COUNT) compares nothing.
    assert _window_status([1, 9, 5], 3, 2) == d.ST_OK
    # A moved entry at or above ROWS, or not above the previous moved one.
    assert _window_status([1, 2, 45, 46], 1, 2) == d.ST_DESC_ERR
    assert _window_status([1, 9, 5, 6], 0, 3) == d.ST_DESC_ERR
    # FIRST at or past COUNT moves nothing and completes OK; NUM past the
    # end stops at COUNT.
    assert _window_status([1, 2, 3], 3, 1) == d.ST_OK
    assert _window_status([1, 2, 3], 7, 100) == d.ST_OK
    assert _window_status([], 0, 1) == d.ST_OK


def test_window_moves_nothing_from_first_past_count():
    model = new_model()
    model.write(DATA, bytes(range(256)))
    model.spad_write(slot_addr(0), d.keep_slot([0, 1, 2]))
    model.spad_write(0, b"\xEE" * 64)
    assert run(model, [d.dma(1, 0, "rd", DATA, 0, 8, rows=8, mem_rs=8, spad_rs=8, gather=True,
                             window=(3, 4), kl=0, kl_tokens=True)]) == d.ST_OK
    assert model.spad_read(0, 64) == b"\xEE" * 64


WINDOW_ERRORS = {
    # WINDOW on a plain 3-D read, or a plain transfer with word 14 set.
    "window without gather": lambda: d.dma(1, 0, "rd", DATA, 0, 4, window=(0, 1)),
    "window on a 3-D write": lambda: d.dma(1, 0, "wr", DATA, 0, 4, window=(0, 1)),
    "word 14 without window": lambda: d.raw(d.words_of(d.dma(1, 0, "rd", DATA, 0, 4))[:14]
                                            + [1 << 16]),
    "gather word 14 without window": lambda: d.raw(
        d.words_of(d.dma(1, 0, "rd", DATA, 0, 4, rows=4, mem_rs=8, gather=True, kl=0,
                         kl_tokens=True))[:14] + [5 | (2 << 16)]),
    "NUM zero": lambda: d.dma(1, 0, "rd", DATA, 0, 4, rows=4, mem_rs=8, gather=True,
                              window=(0, 0), kl=0, kl_tokens=True),
    "word 15 with window": lambda: d.raw(
        d.words_of(d.dma(1, 0, "rd", DATA, 0, 4, rows=4, mem_rs=8, gather=True,
                         window=(0, 2), kl=0, kl_tokens=True))[:15] + [1]),
}


@pytest.mark.parametrize("name", sorted(WINDOW_ERRORS))
def test_window_descriptor_errors(name):
    model = new_model()
    log_desc(model)
    model.write(DATA, bytes(64))
    model.spad_write(slot_addr(0), d.keep_slot([0, 1, 2]))
    assert run(model, [WINDOW_ERRORS[name]()]) == d.ST_DESC_ERR
    assert model.faults.events[-1].src == d.FLT_DESC


def test_window_with_scatter_and_gather_legal_forms():
    model = new_model()
    model.spad_write(slot_addr(0), d.keep_slot([0, 2, 3]))
    model.write(DATA, bytes(64))
    body = [d.dma(1, 0, "rd", DATA, 0, 4, rows=4, mem_rs=8, gather=True, window=(1, 1),
                  kl=0, kl_tokens=True),
            d.dma(1, 1, "wr", DATA, 0, 4, rows=4, mem_rs=8, scatter=True, window=(0, 9),
                  kl=0, kl_tokens=True)]
    assert run(model, body) == d.ST_OK


# ---------------------------------------------------------------- MATMUL mode word


def put_params(model, n, rng, zb_signed=True):
    bias = rng.integers(-5000, 5000, n)
    mult = rng.integers(1 << 28, 1 << 30, n)
    shift = rng.integers(0, 10, n)
    zb = rng.integers(-128, 128, n) if zb_signed else rng.integers(0, 256, n)
    model.spad_write(SP, d.param_records(bias, mult, shift, zb))
    return bias, mult, shift, zb


def wrap(x):
    return ((np.asarray(x, np.int64) + (1 << 31)) % (1 << 32)) - (1 << 31)


def int32_out(model, rows, cols, stride, addr=SC):
    raw = np.frombuffer(model.spad_read(addr, rows * stride), np.uint8).reshape(rows, stride)
    return raw[:, :4 * cols].copy().view("<i4").astype(np.int64)


@pytest.mark.parametrize("seed", range(10))
def test_grouped_matmul_against_einsum_per_group(seed):
    rng = np.random.default_rng(0x6900 + seed)
    m = int(rng.integers(1, 40))
    n = int(rng.integers(1, 17))
    gk = int(rng.integers(1, 70))
    k = n * gk
    a_signed, b_signed = bool(rng.integers(0, 2)), bool(rng.integers(0, 2))
    a_zp = int(rng.integers(-128, 128)) if a_signed else int(rng.integers(0, 256))
    a_st = -(-k // 8) * 8 + 8 * int(rng.integers(0, 3))
    a = rng.integers(0, 256, (m, a_st), dtype=np.uint8)
    bvec = rng.integers(0, 256, k, dtype=np.uint8)
    model = new_model()
    model.spad_write(SA, a.tobytes())
    model.spad_write(SB, bvec.tobytes())
    bias, _, _, zb = put_params(model, n, rng, b_signed)
    c_st = -(-4 * n // 8) * 8
    status = run(model, [d.matmul(1, SA, SB, SC, SP, m, n, k, a_st, 8 * int(rng.integers(0, 99)),
                                  c_st, a_signed=a_signed, b_signed=b_signed, a_zp=a_zp,
                                  out_fmt="int32", bias=True, grouped=True, group_k=gk,
                                  b_kmajor=bool(rng.integers(0, 2)))])
    assert status == d.ST_OK
    av = a[:, :k].astype(np.int64)
    if a_signed:
        av = np.where(av >= 128, av - 256, av)
    bv = bvec.astype(np.int64)
    if b_signed:
        bv = np.where(bv >= 128, bv - 256, bv)
    ref = np.einsum("mng,ng->mn", (av - a_zp).reshape(m, n, gk),
                    bv.reshape(n, gk) - np.asarray(zb)[:, None])
    assert np.array_equal(int32_out(model, m, n, c_st), wrap(ref + bias[None, :]))


def test_grouped_head_mask_and_keep_list():
    rng = np.random.default_rng(0x6A00)
    m, n, gk = 13, 6, 16
    k = n * gk
    a = rng.integers(0, 256, (m, k), dtype=np.uint8)
    bvec = rng.integers(0, 256, k, dtype=np.uint8)
    model = new_model()
    model.spad_write(SA, a.tobytes())
    model.spad_write(SB, bvec.tobytes())
    bias, _, _, zb = put_params(model, n, rng)
    fill = rng.integers(0, 256, m * 24, dtype=np.uint8).tobytes()
    model.spad_write(SC, fill)
    mask = 0b100101  # heads 1, 3 and 4 pruned
    model.spad_write(slot_addr(3), d.keep_slot(range(9), mask))
    status = run(model, [d.matmul(1, SA, SB, SC, SP, m, n, k, k, 0, 24, out_fmt="int32",
                                  grouped=True, group_k=gk, kl=3, kl_tokens=True,
                                  kl_heads=True)])
    assert status == d.ST_OK
    bv = np.where(bvec >= 128, bvec.astype(np.int64) - 256, bvec)
    ref = np.einsum("mng,ng->mn", a.astype(np.int64).reshape(m, n, gk),
                    bv.reshape(n, gk) - zb[:, None]) + bias[None, :]
    got = int32_out(model, m, n, 24)
    old = np.frombuffer(fill, np.uint8).reshape(m, 24)[:, :4 * n].copy().view("<i4")
    for col in range(n):
        if mask >> col & 1:
            assert np.array_equal(got[:9, col], wrap(ref[:9, col]))
        else:
            assert np.array_equal(got[:, col], old[:, col])
    # Rows at and above COUNT are not written.
    assert np.array_equal(got[9:], old[9:])


def pack_nibbles(x):
    """Bytes of 4-bit elements [M, K] (element k in byte k >> 1, even k in
    bits 3:0), rows padded to a multiple of 8 bytes."""
    m, k = x.shape
    width = -(-((k + 1) // 2) // 8) * 8
    e = np.zeros((m, 2 * width), dtype=np.uint8)
    e[:, :k] = x & 15
    return (e[:, 0::2] | (e[:, 1::2] << 4)).astype(np.uint8), width


@pytest.mark.parametrize("grouped", [False, True])
@pytest.mark.parametrize("seed", range(6))
def test_nibble_planes_recombine_to_the_int8_product(seed, grouped):
    rng = np.random.default_rng(0x7700 + seed + 64 * grouped)
    m = int(rng.integers(1, 30))
    n = int(rng.integers(1, 9))
    gk = int(rng.integers(1, 40))
    k = n * gk if grouped else int(rng.integers(1, 90))
    a8 = rng.integers(-128, 128, (m, k)).astype(np.int64)
    hi, lo = a8 >> 4, a8 & 15  # a = 16*hi + lo, hi signed 4-bit, lo unsigned
    assert np.array_equal(16 * hi + lo, a8)
    b = rng.integers(-128, 128, (n, k)).astype(np.int8)
    bvec = rng.integers(-128, 128, k).astype(np.int8)
    model = new_model()
    b_st = -(-k // 8) * 8
    if grouped:
        model.spad_write(SB, bvec.tobytes())
    else:
        model.spad_write(SB, np.pad(b, ((0, 0), (0, b_st - k))).tobytes())
    put_params(model, n, rng)
    c_st = -(-4 * n // 8) * 8
    outs = {}
    for name, plane, data in (("hi", 1, hi), ("lo", 2, lo)):
        packed, width = pack_nibbles(data)
        model.spad_write(SA, packed.tobytes())
        assert run(model, [d.matmul(1, SA, SB, SC, SP, m, n, k, width, b_st, c_st,
                                    out_fmt="int32", bias=False, grouped=grouped,
                                    group_k=gk if grouped else 0, a_plane=plane)]) == d.ST_OK
        outs[name] = int32_out(model, m, n, c_st)
    a_st = -(-k // 8) * 8
    model.spad_write(SA, np.pad(a8.astype(np.int8), ((0, 0), (0, a_st - k))).tobytes())
    assert run(model, [d.matmul(1, SA, SB, SC, SP, m, n, k, a_st, b_st, c_st, out_fmt="int32",
                                bias=False, a_signed=True, grouped=grouped,
                                group_k=gk if grouped else 0)]) == d.ST_OK
    full = int32_out(model, m, n, c_st)
    assert np.array_equal(wrap(outs["hi"] + outs["lo"]), full)
    # And each plane against NumPy directly.
    zb = np.frombuffer(model.spad_read(SP, 16 * n), np.uint8).reshape(n, 16)[:, 9]
    zb = np.where(zb >= 128, zb.astype(np.int64) - 256, zb)
    if grouped:
        bd = bvec.astype(np.int64).reshape(n, gk) - zb[:, None]
        ref_hi = np.einsum("mng,ng->mn", 16 * hi.reshape(m, n, gk), bd)
    else:
        ref_hi = (16 * hi) @ (b.astype(np.int64) - zb[:, None]).T
    assert np.array_equal(outs["hi"], ref_hi)


@pytest.mark.parametrize("out_fmt", ["int32", "int8", "fp32", "bf16"])
def test_c_trans_stores_the_transpose(out_fmt):
    rng = np.random.default_rng(0x7E00)
    m, n, k = 37, 5, 24
    size = {"int32": 4, "int8": 1, "fp32": 4, "bf16": 2}[out_fmt]
    a = rng.integers(0, 256, (m, k), dtype=np.uint8)
    b = rng.integers(-128, 128, (n, k)).astype(np.int8)
    model = new_model()
    model.spad_write(SA, a.tobytes())
    model.spad_write(SB, b.tobytes())
    if out_fmt in ("fp32", "bf16"):
        recs = b"".join(struct.pack("<ifBB6x", int(rng.integers(-99, 99)),
                                    float(rng.uniform(0.001, 0.1)), 0, 0) for _ in range(n))
        model.spad_write(SP, recs)
    else:
        put_params(model, n, rng)
    row_st = -(-m * size // 8) * 8 + 8
    plain_st = -(-n * size // 8) * 8
    common = dict(out_fmt=out_fmt, bias=True)
    assert run(model, [d.matmul(1, SA, SB, SC, SP, m, n, k, k, k, plain_st, **common)]) == 0
    plain = np.frombuffer(model.spad_read(SC, m * plain_st), np.uint8).reshape(m, plain_st)
    fill = rng.integers(0, 256, n * row_st, dtype=np.uint8).tobytes()
    model.spad_write(0x50000, fill)
    assert run(model, [d.matmul(1, SA, SB, 0x50000, SP, m, n, k, k, k, row_st, c_trans=True,
                                **common)]) == 0
    trans = np.frombuffer(model.spad_read(0x50000, n * row_st), np.uint8).reshape(n, row_st)
    for col in range(n):
        for row in range(m):
            assert bytes(trans[col, row * size:(row + 1) * size]) == bytes(
                plain[row, col * size:(col + 1) * size])
    # Bytes between the columns' last element and the next column keep the fill.
    old = np.frombuffer(fill, np.uint8).reshape(n, row_st)
    assert np.array_equal(trans[:, m * size:], old[:, m * size:])


def test_c_trans_with_keep_list_writes_count_rows():
    rng = np.random.default_rng(0x7E10)
    m, n, k = 12, 4, 8
    model = new_model()
    model.spad_write(SA, rng.integers(0, 256, m * k, dtype=np.uint8).tobytes())
    model.spad_write(SB, rng.integers(0, 256, n * k, dtype=np.uint8).tobytes())
    put_params(model, n, rng)
    model.spad_write(SC, b"\xA5" * (n * 64))
    model.spad_write(slot_addr(0), d.keep_slot(range(5)))
    assert run(model, [d.matmul(1, SA, SB, SC, SP, m, n, k, k, k, 64, out_fmt="int32",
                                c_trans=True, kl=0, kl_tokens=True)]) == d.ST_OK
    out = np.frombuffer(model.spad_read(SC, n * 64), np.uint8).reshape(n, 64)
    assert np.all(out[:, 20:] == 0xA5) and not np.all(out[:, :20] == 0xA5)


MM = dict(a=SA, b=SB, c=SC, p=SP, m=4, n=2, k=8, a_stride=8, b_stride=8, c_stride=8)
MODE_ERRORS = {
    "mode bit 4 (A_GKMAJOR) without GROUPED": dict(a_gkmajor=True),
    "reserved mode bit 15": dict(mode_rsvd=0x40),
    "A_PLANE 3": dict(a_plane=3),
    "GROUPED with GROUP_K 0": dict(grouped=True, group_k=0),
    "GROUP_K without GROUPED": dict(group_k=4),
    "GROUPED with K not N*GROUP_K": dict(grouped=True, group_k=3),
    "GROUPED with A_KMAJOR": dict(grouped=True, group_k=4, a_kmajor=True),
    "GROUPED with BF16 input": dict(grouped=True, group_k=4, in_fmt=1, b_signed=False),
    "GROUPED with HM_N": dict(grouped=True, group_k=4, hm_n=True, head_n=4, kl=0,
                              kl_heads=True),
    "GROUPED with HM_K": dict(grouped=True, group_k=4, hm_k=True, head_k=8, kl=0,
                              kl_heads=True),
    "A_PLANE with A_ZP": dict(a_plane=1, a_zp=3),
    "A_PLANE with A_KMAJOR": dict(a_plane=2, a_kmajor=True),
}


@pytest.mark.parametrize("name", sorted(MODE_ERRORS))
def test_mode_word_descriptor_errors(name):
    model = new_model()
    log_desc(model)
    model.spad_write(slot_addr(0), d.keep_slot([0], 1))
    model.spad_write(SC, b"\x5A" * 64)
    assert run(model, [d.matmul(1, **dict(MM, **MODE_ERRORS[name]))]) == d.ST_DESC_ERR
    ev = model.faults.events[-1]
    assert ev.src == d.FLT_DESC and not ev.info_specified
    assert model.spad_read(SC, 64) == b"\x5A" * 64


def test_mode_word_legal_forms_and_conv_kernel_word():
    model = new_model()
    legal = [dict(grouped=True, group_k=4), dict(a_plane=1), dict(a_plane=2, c_trans=True),
             dict(grouped=True, group_k=4, a_plane=1, c_trans=True),
             dict(grouped=True, group_k=4, kl=0, kl_heads=True)]
    model.spad_write(slot_addr(0), d.keep_slot([0], 1))
    for kw in legal:
        assert run(model, [d.matmul(1, **dict(MM, **kw))]) == d.ST_OK, kw
    # A zero mode word is the MATMUL of before; CONV keeps its kernel word.
    conv = d.conv(1, SA, SB, SC, SP, 2, 8, 1, 1, 1, 1, 1, 8, 8, 8, 64, 8)
    assert run(model, [conv]) == d.ST_OK
