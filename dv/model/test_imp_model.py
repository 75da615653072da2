"""Self-tests of the model's SELECT-class commands, keep-list slots, gather,
scatter and head masks (pytest).

FP32 additions are checked against an exact rational evaluation rounded by
hand (round to nearest even, flush rules of the floating-point
conventions), selections against a rank count (an entry is kept when fewer
than k candidates beat it), and data movement and matmuls against byte
loops and NumPy, all written from Descriptors, jobs and numerics.
"""

import struct
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import nh_desc as d  # noqa: E402
from model import nh_imp_model as imp  # noqa: E402
from model import nh_model  # noqa: E402

RING_BASE = 0x0010_0000
REC_BASE = 0x0020_0000
KL_BASE = 0x3000  # scratchpad byte address of slot 0 in these tests
KL_SHIFT = 9  # 512-byte slots (256 tokens in smallcell)
NAN = 0x7FC00000

# ---------------------------------------------------------------------------
# Reference FP32 addition: exact sum, rounded by hand
# ---------------------------------------------------------------------------


def _value(bits):
    """Exact value of an FP32 bit pattern (None for NaN, +-inf as strings)."""
    sign = -1 if bits >> 31 else 1
    exp = (bits >> 23) & 0xFF
    man = bits & 0x7FFFFF
    if exp == 0xFF:
        return None if man else ("inf" if sign > 0 else "-inf")
    if exp == 0:
        return Fraction(0) if sign > 0 else "-0"  # inputs with zero exponent are zero
    return sign * Fraction((1 << 23) | man, 1 << 23) * Fraction(2) ** (exp - 127)


def _round_fp32(x):
    """Round a nonzero Fraction to FP32 bits: nearest, ties to even, with an
    unbounded exponent below (the flush rule handles the small results)."""
    sign = 0x80000000 if x < 0 else 0
    a = abs(x)
    e = a.numerator.bit_length() - a.denominator.bit_length()
    while Fraction(2) ** e > a:
        e -= 1
    while Fraction(2) ** (e + 1) <= a:
        e += 1
    scaled = a / Fraction(2) ** (e - 23)  # in [2^23, 2^24)
    q, r = divmod(scaled.numerator, scaled.denominator)
    frac = Fraction(r, scaled.denominator)
    if frac > Fraction(1, 2) or (frac == Fraction(1, 2) and q & 1):
        q += 1
    if q == 1 << 24:
        q >>= 1
        e += 1
    if e > 127:
        return sign | 0x7F800000
    if e < -126:
        return sign  # below 2^-126 after rounding: zero of the result's sign
    return sign | ((e + 127) << 23) | (q & 0x7FFFFF)


def ref_add(a_bits, b_bits):
    a, b = _value(a_bits), _value(b_bits)
    if a is None or b is None:
        return NAN
    if isinstance(a, str) or isinstance(b, str):
        infs = [v for v in (a, b) if v in ("inf", "-inf")]
        if len(set(infs)) == 2:
            return NAN
        if infs:
            return 0x7F800000 if infs[0] == "inf" else 0xFF800000
        # One or both are -0.
        other = b if a == "-0" else a
        if other == "-0":
            return 0x80000000
        return 0 if other == 0 else _round_fp32(other)
    s = a + b
    if s == 0:
        return 0  # x + (-x) is +0
    return _round_fp32(s)


_SPECIAL = [0, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x80800000, 0x00800001,
            0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000,
            0x7FC00000, 0x7F800001, 0xFFFFFFFF, 0x33800000, 0x4B800000, 0x00FFFFFF]


def test_fp32_add_special_values():
    for a in _SPECIAL:
        for b in _SPECIAL:
            got = int(imp.fp32_add(np.uint32(a), np.uint32(b)))
            assert got == ref_add(a, b), f"{a:#010x} + {b:#010x}: {got:#010x}"


def test_fp32_add_flush_and_ties():
    # Difference of two normals landing in the subnormal range flushes.
    assert int(imp.fp32_add(np.uint32(0x00800001), np.uint32(0x80800000))) == 0
    assert int(imp.fp32_add(np.uint32(0x80800001), np.uint32(0x00800000))) == 0x80000000
    # 1 + 2^-24 is a tie: rounds to even (1.0); 1 + 3*2^-24 rounds up.
    assert int(imp.fp32_add(np.uint32(0x3F800000), np.uint32(0x33800000))) == 0x3F800000
    assert int(imp.fp32_add(np.uint32(0x3F800001), np.uint32(0x33800000))) == 0x3F800002
    # Overflow to infinity.
    assert int(imp.fp32_add(np.uint32(0x7F7FFFFF), np.uint32(0x7F7FFFFF))) == 0x7F800000


@pytest.mark.parametrize("seed", range(4))
def test_fp32_add_random_vs_exact(seed):
    rng = np.random.default_rng(900 + seed)
    a = rng.integers(0, 1 << 32, 3000, dtype=np.uint64).astype(np.uint32)
    # Operands of near exponents so that cancellation and rounding both occur.
    b = (a ^ rng.integers(0, 1 << 26, 3000, dtype=np.uint64).astype(np.uint32))
    b[::3] ^= np.uint32(0x80000000)
    got = imp.fp32_add(a, b)
    for x, y, g in zip(a, b, got):
        assert int(g) == ref_add(int(x), int(y)), f"{int(x):#010x} + {int(y):#010x}"


# ---------------------------------------------------------------------------
# Selection rule
# ---------------------------------------------------------------------------


def ref_select(scores, cand, k):
    """Rank count: candidate i is kept when fewer than k candidates beat it
    (higher unsigned score, or equal score and lower index)."""
    idx = [i for i in range(len(scores)) if cand[i]]
    kept = []
    for i in idx:
        beat = sum(1 for j in idx if int(scores[j]) > int(scores[i])
                   or (scores[j] == scores[i] and j < i))
        if beat < k:
            kept.append(i)
    return kept


@pytest.mark.parametrize("case", ["random", "ties", "equal", "two", "sorted", "reverse",
                                  "negative", "nan"])
def test_top_k_against_rank_count(case):
    rng = np.random.default_rng(hash(case) % 1000)
    n = 97
    scores = {
        "random": rng.integers(0, 0x7F800000, n),
        "ties": rng.integers(0, 4, n) * 0x01000000 + 0x3F000000,
        "equal": np.full(n, 0x3F800000),
        "two": rng.choice([0x3F800000, 0x40000000], n),
        "sorted": np.arange(n) * 0x10000 + 0x3F000000,
        "reverse": (n - np.arange(n)) * 0x10000 + 0x3F000000,
        "negative": rng.choice([0x3F800000, 0xBF800000, 0x00000000], n),
        "nan": rng.choice([0x7F800000, NAN, 0x3F800000], n),
    }[case].astype(np.uint32)
    cand = rng.random(n) < 0.8
    for k in (1, 2, 5, 31, int(cand.sum()) - 1, int(cand.sum()), int(cand.sum()) + 3, 500):
        got = list(imp.top_k(scores, cand, k))
        assert got == ref_select(scores, cand, k), f"{case} k={k}"
        assert len(got) == min(k, int(cand.sum()))


# ---------------------------------------------------------------------------
# Commands through the model
# ---------------------------------------------------------------------------


def _model(cfg=None):
    model = nh_model.NpuModel(cfg or nh_model.ModelConfig.smallcell(mem_size=4 << 20))
    model.reg_write(d.REG_KL_BASE, KL_BASE)
    model.reg_write(d.REG_KL_SHIFT, KL_SHIFT)
    return model


def _run(model, job, body, ring=0):
    view = d.Ring(RING_BASE + ring * 0x10000, 64)
    model.setup_ring(ring, view.base, 64)
    model.doorbell(ring, view.push(model, [d.job_begin(job)] + body + [d.job_end(job, REC_BASE)]))
    model.run()
    return struct.unpack("<II", model.read(REC_BASE, 8)) if model.records else None


def _slot(model, slot):
    addr = KL_BASE + (slot << KL_SHIFT)
    count, mask = struct.unpack("<HH", model.spad_read(addr, 4))
    idx = np.frombuffer(model.spad_read(addr + 8, 2 * count), "<u2").tolist()
    return count, mask, idx, model.spad_read(addr + 4, 4)


def _f32(values):
    return np.asarray(values, dtype=np.float32).astype("<f4").tobytes()


def test_kl_registers():
    model = _model()
    assert model.reg_read(d.REG_KL_BASE) == KL_BASE
    model.reg_write(d.REG_KL_BASE, 0x1234567F)
    assert model.reg_read(d.REG_KL_BASE) == 0x12345640
    model.reg_write(d.REG_KL_SHIFT, 3)
    assert model.reg_read(d.REG_KL_SHIFT) == d.KL_SHIFT_MIN
    model.reg_write(d.REG_KL_SHIFT, 31)
    assert model.reg_read(d.REG_KL_SHIFT) == d.KL_SHIFT_MAX


def test_clear_add_select_store():
    rng = np.random.default_rng(11)
    model = _model()
    t, h = 200, 3
    v1 = rng.random(t).astype(np.float32)
    v2 = rng.random(t).astype(np.float32)
    hv = np.array([0.5, 2.0, 1.0], np.float32)
    model.spad_write(0x0000, _f32(v1))
    model.spad_write(0x0400, _f32(v2))
    model.spad_write(0x0800, _f32(hv))
    body = [
        d.imp_clear(1, t, h, 0),
        d.imp_add(1, 0x0000, 0, t),
        d.imp_add(1, 0x0400, 0, t),
        d.imp_add(1, 0x0800, 0, h, src="heads"),
        d.select(1, 2, 37),
        d.select(1, 3, 2, src="heads"),
        d.imp_store(1, 0x1000),
    ]
    assert _run(model, 1, body) == (1, d.ST_OK)
    scores = imp.fp32_add(imp.fp32_add(np.zeros(t, np.uint32), v1.view(np.uint32)),
                          v2.view(np.uint32))
    expect = ref_select(scores, np.ones(t, bool), 37)
    count, mask, idx, zero = _slot(model, 2)
    assert (count, idx, zero) == (37, expect, bytes(4))
    assert mask == 0b111  # head bits at the time of the token select
    count, mask, idx, _ = _slot(model, 3)
    assert (count, mask, idx) == (2, 0b110, [1, 2])
    image = model.spad_read(0x1000, d.image_bytes(256, 4))
    assert struct.unpack_from("<HBBB3x", image, 0) == (t, h, 0, 0)
    assert struct.unpack_from("<H6x", image, 8) == (0b110,)
    tok_bits = np.unpackbits(np.frombuffer(image[16:48], np.uint8), bitorder="little")
    assert np.flatnonzero(tok_bits).tolist() == expect
    heads = np.frombuffer(image[48:64], "<u4")
    assert heads.tolist() == hv.view(np.uint32).tolist() + [0]
    toks = np.frombuffer(image[64:64 + 1024], "<u4")
    assert np.array_equal(toks[:t], scores) and not toks[t:].any()


def test_second_select_takes_only_candidates_and_warmup():
    model = _model()
    vals = np.arange(16, dtype=np.float32)
    model.spad_write(0, _f32(vals))
    body = [d.imp_clear(2, 16, 4, 1), d.imp_add(2, 0, 0, 16), d.select(2, 0, 4)]
    assert _run(model, 2, body) == (2, d.ST_OK)
    assert _slot(model, 0)[2] == list(range(16))  # warm-up: every candidate kept
    model = _model()
    model.spad_write(0, _f32(vals))
    # Pruned entries take no part in a later select, even with the best score.
    model.spad_write(0x100, _f32(np.full(16, 100.0)))
    body = [d.imp_clear(2, 16, 4, 0), d.imp_add(2, 0, 0, 16), d.select(2, 0, 6),
            d.imp_add(2, 0x100, 0, 4), d.select(2, 1, 3), d.select(2, 4, 100)]
    assert _run(model, 2, body) == (2, d.ST_OK)
    assert _slot(model, 0)[2] == [10, 11, 12, 13, 14, 15]
    assert _slot(model, 1)[2] == [13, 14, 15]
    assert _slot(model, 4)[2] == [13, 14, 15]


def test_load_roundtrip_and_layers():
    model = _model()
    image = bytearray(d.image_bytes(256, 4))
    struct.pack_into("<HBBB", image, 0, 10, 2, 3, 3)  # L = W: pruning selects
    struct.pack_into("<H", image, 8, 0b11)
    image[16] = 0xFF
    image[17] = 0x03
    toks = np.zeros(256, np.uint32)
    toks[:10] = [5, 9, 9, 1, 0, 7, 9, 3, 2, 8]
    image[64:64 + 1024] = toks.astype("<u4").tobytes()
    model.spad_write(0x1000, bytes(image))
    body = [d.imp_load(3, 0x1000), d.select(3, 5, 3), d.imp_store(3, 0x1800)]
    assert _run(model, 3, body) == (3, d.ST_OK)
    assert _slot(model, 5)[2] == [1, 2, 6]
    out = model.spad_read(0x1800, len(image))
    assert out[:16] == bytes(image[:16])
    assert out[16:18] == bytes([0x46, 0x00])


def test_load_drops_bits_above_counts():
    model = _model()
    image = bytearray(d.image_bytes(256, 4))
    struct.pack_into("<HBBB", image, 0, 5, 2, 0, 0)
    struct.pack_into("<H", image, 8, 0b1111)
    image[16:48] = bytes([0xFF] * 32)
    model.spad_write(0x1000, bytes(image))
    assert _run(model, 3, [d.imp_load(3, 0x1000), d.imp_store(3, 0x1800)]) == (3, d.ST_OK)
    out = model.spad_read(0x1800, 48)
    assert struct.unpack_from("<H", out, 8)[0] == 0b11
    assert out[16] == 0x1F and not any(out[17:48])


@pytest.mark.parametrize("name", ["select_before_clear", "add_before_clear",
                                  "store_before_clear", "k_zero", "no_slot", "kl_tokens",
                                  "clear_zero_tokens", "clear_too_many", "clear_zero_heads",
                                  "add_past_end", "add_unaligned", "load_bad_count",
                                  "select_reserved", "add_kl_en", "clear_kl_en"])
def test_select_class_descriptor_errors(name):
    model = _model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    model.spad_write(0x1000, bytes(d.image_bytes(256, 4)))  # T = 0: a bad count
    clear = d.imp_clear(4, 8, 2)
    bad = {
        "select_before_clear": [d.select(4, 0, 1)],
        "add_before_clear": [d.imp_add(4, 0, 0, 1)],
        "store_before_clear": [d.imp_store(4, 0)],
        "k_zero": [clear, d.select(4, 0, 0)],
        "no_slot": [clear, d.select(4, None, 3)],
        "kl_tokens": [clear, d.select(4, 0, 3, kl_tokens=True)],
        "clear_zero_tokens": [d.imp_clear(4, 0, 2)],
        "clear_too_many": [d.imp_clear(4, 257, 2)],
        "clear_zero_heads": [d.imp_clear(4, 8, 0)],
        "add_past_end": [clear, d.imp_add(4, 0, 250, 7)],
        "add_unaligned": [clear, d.imp_add(4, 2, 0, 1)],
        "load_bad_count": [d.imp_load(4, 0x1000), d.select(4, 0, 1)],
        "select_reserved": [clear, d.raw(d.words_of(d.select(4, 0, 1))[:2] + [1 | (1 << 20)])],
        "add_kl_en": [clear, d.imp_add(4, 0, 0, 1, kl=2)],
        "clear_kl_en": [d.imp_clear(4, 8, 2, kl=0)],
    }[name]
    _run(model, 4, bad)
    statuses = [x.status for x in model.log if x.op.startswith(("SELECT", "IMP"))]
    assert d.ST_DESC_ERR in statuses
    assert model.faults.first_src == d.FLT_DESC
    if name == "load_bad_count":
        assert statuses == [d.ST_DESC_ERR, d.ST_DESC_ERR]  # the tables stay not cleared


def test_tables_not_cleared_at_next_job():
    model = _model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    assert _run(model, 5, [d.imp_clear(5, 8, 2)]) == (5, d.ST_OK)
    model.records.clear()
    assert _run(model, 6, [d.select(6, 0, 1)]) == (6, d.ST_DESC_ERR)


# ---------------------------------------------------------------------------
# Gather, scatter, head masks
# ---------------------------------------------------------------------------


def _gather_ref(mem, spad, f, indices, head_mask):
    size = len(spad)
    for z in range(f["planes"]):
        if head_mask is not None and not head_mask >> z & 1:
            continue
        for j, i in enumerate(indices):
            for x in range(f["row_bytes"]):
                src = f["mem"] + z * f["mem_ps"] + i * f["mem_rs"] + x
                dst = (f["spad"] + z * f["spad_ps"] + j * f["spad_rs"] + x) % size
                if f["dir"] == 0:
                    spad[dst] = mem[src]
                else:
                    mem[src] = spad[dst]


@pytest.mark.parametrize("seed", range(10))
def test_gather_scatter_vs_byte_loop(seed):
    rng = np.random.default_rng(700 + seed)
    model = _model(nh_model.ModelConfig.smallcell(mem_size=4 << 20)
                   if seed % 2 else nh_model.ModelConfig.macrocell(mem_size=4 << 20))
    model.reg_write(d.REG_KL_BASE, KL_BASE)
    model.reg_write(d.REG_KL_SHIFT, KL_SHIFT)
    mem0 = rng.integers(0, 256, 1 << 20).astype(np.uint8)
    model.write(0, mem0.tobytes())
    spad0 = rng.integers(0, 256, model.cfg.spad_bytes).astype(np.uint8)
    model.spad_write(0, spad0.tobytes())
    rows = int(rng.integers(1, 200))
    n = [0, 1, rows][seed % 3] if seed < 3 else int(rng.integers(0, rows + 1))
    indices = sorted(rng.choice(rows, n, replace=False).tolist())
    planes = int(rng.integers(1, 4))
    head_mask = int(rng.integers(0, 1 << planes)) if seed % 4 == 1 else None
    kl_slot = int(rng.integers(0, 4))
    model.spad_write(KL_BASE + (kl_slot << KL_SHIFT), d.keep_slot(indices, head_mask or 0))
    row_bytes = int(rng.integers(1, 40))
    mem_rs = row_bytes + int(rng.integers(0, 70))
    mem_ps = rows * mem_rs + int(rng.integers(0, 50))
    spad_rs = row_bytes + int(rng.integers(0, 5))
    spad_ps = max(1, n) * spad_rs + int(rng.integers(0, 9))
    direction = "rd" if seed % 2 == 0 else "wr"
    mem = 4096 - int(rng.integers(1, 100))
    f = dict(dir=0 if direction == "rd" else 1, planes=planes, row_bytes=row_bytes,
             mem=mem, mem_rs=mem_rs, mem_ps=mem_ps, spad=int(rng.integers(0, 0x800)),
             spad_rs=spad_rs, spad_ps=spad_ps)
    desc = d.dma(7, 1, direction, mem, f["spad"], row_bytes, rows=rows, planes=planes,
                 mem_rs=mem_rs, mem_ps=mem_ps, spad_rs=spad_rs, spad_ps=spad_ps,
                 max_len=int(rng.choice([0, 3, 255])), gather=direction == "rd",
                 scatter=direction == "wr", kl=kl_slot, kl_tokens=True,
                 kl_heads=head_mask is not None)
    exp_mem = mem0.copy()
    exp_spad = np.frombuffer(model.spad_read(0, model.cfg.spad_bytes), np.uint8).copy()
    _gather_ref(exp_mem, exp_spad, f, indices, head_mask)
    assert _run(model, 7, [desc]) == (7, d.ST_OK)
    assert np.array_equal(np.frombuffer(model.read(0, 1 << 20), np.uint8), exp_mem)
    assert np.array_equal(np.frombuffer(model.spad_read(0, model.cfg.spad_bytes), np.uint8),
                          exp_spad)


def test_head_mask_on_plain_dma_with_halo():
    model = _model()
    model.write(0x5000, bytes(range(1, 97)))
    model.spad_write(KL_BASE, d.keep_slot([], 0b101))
    desc = d.dma(8, 0, "rd", 0x5000, 0x100, 8, rows=2, planes=3, mem_rs=8, mem_ps=32,
                 spad_rs=10, spad_ps=64, pad=(1, 0, 1, 1), pad_byte=0xEE, kl=0, kl_heads=True)
    before = model.spad_read(0x100, 192)
    assert _run(model, 8, [desc]) == (8, d.ST_OK)
    out = model.spad_read(0x100, 192)
    assert out[64:128] == before[64:128]  # head 1 pruned: plane 1 untouched
    for z in (0, 2):
        plane = out[64 * z:64 * z + 30]
        assert plane[:10] == bytes([0xEE] * 10)
        assert plane[10:20] == bytes([0xEE]) + bytes(range(1 + 32 * z, 9 + 32 * z)) + b"\xee"


@pytest.mark.parametrize("name", ["index_at_rows", "not_ascending", "gather_no_tokens",
                                  "gather_no_kl_en", "gather_write", "scatter_read",
                                  "both", "gather_halo", "heads_many_planes",
                                  "heads_without_kl_en", "tokens_without_gather",
                                  "count_above_rows"])
def test_gather_descriptor_errors(name):
    model = _model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    model.spad_write(KL_BASE, d.keep_slot([0, 3, 9], 0xF))
    model.spad_write(KL_BASE + (1 << KL_SHIFT), d.keep_slot([0, 3, 3], 0xF))
    g = dict(chan=0, dir="rd", mem=0x4000, spad=0, row_bytes=8, rows=10, mem_rs=16, spad_rs=8)
    desc = {
        "index_at_rows": d.dma(9, **dict(g, rows=9), gather=True, kl=0, kl_tokens=True),
        "not_ascending": d.dma(9, **g, gather=True, kl=1, kl_tokens=True),
        "gather_no_tokens": d.dma(9, **g, gather=True, kl=0),
        "gather_no_kl_en": d.dma(9, **g, gather=True, kl_tokens=True),
        "gather_write": d.dma(9, **dict(g, dir="wr"), gather=True, kl=0, kl_tokens=True),
        "scatter_read": d.dma(9, **g, scatter=True, kl=0, kl_tokens=True),
        "both": d.dma(9, **dict(g, dir="wr"), gather=True, scatter=True, kl=0, kl_tokens=True),
        "gather_halo": d.dma(9, **g, pad=(1, 0, 0, 0), gather=True, kl=0, kl_tokens=True),
        "heads_many_planes": d.dma(9, **g, planes=17, kl=0, kl_heads=True),
        "heads_without_kl_en": d.dma(9, **g, kl_heads=True),
        "tokens_without_gather": d.dma(9, **g, kl=0, kl_tokens=True),
        "count_above_rows": d.dma(9, **dict(g, rows=2), gather=True, kl=0, kl_tokens=True),
    }[name]
    _run(model, 9, [desc])
    assert [x.status for x in model.log if x.op == "DMA"] == [d.ST_DESC_ERR]
    assert model.faults.first_info == 0x4000  # the DMA's DESC info: the MEM field


# ---------------------------------------------------------------------------
# ARRAY keep list and head mask
# ---------------------------------------------------------------------------


def _matmul_setup(rng, model, m, n, k):
    a = rng.integers(0, 256, (m, k)).astype(np.uint8)
    b = rng.integers(-128, 128, (k, n)).astype(np.int8)
    a_stride, b_stride, c_stride = (k + 7) // 8 * 8, (k + 7) // 8 * 8, (4 * n + 7) // 8 * 8
    for r in range(m):
        model.spad_write(0x0000 + r * a_stride, a[r].tobytes())
    for c in range(n):
        model.spad_write(0x1000 + c * b_stride, b[:, c].tobytes())
    model.spad_write(0x2800, d.param_records(0, 0, 0, 0))
    model.spad_write(0x2800, d.param_records([0] * n, 0, 0, 0))
    return a, b, a_stride, b_stride, c_stride


@pytest.mark.parametrize("count", [0, 1, 5, 12])
def test_matmul_keep_list_count(count):
    rng = np.random.default_rng(30 + count)
    model = _model()
    m, n, k = 12, 8, 16
    a, b, a_stride, b_stride, c_stride = _matmul_setup(rng, model, m, n, k)
    model.spad_write(KL_BASE, d.keep_slot(range(count)))
    model.spad_write(0x2000, bytes([0xA5] * (m * c_stride)))
    desc = d.matmul(10, 0, 0x1000, 0x2000, 0x2800, m, n, k, a_stride, b_stride, c_stride,
                    out_fmt="int32", bias=False, kl=0, kl_tokens=True)
    assert _run(model, 10, [desc]) == (10, d.ST_OK)
    ref = a.astype(np.int64) @ b.astype(np.int64)
    for r in range(m):
        got = np.frombuffer(model.spad_read(0x2000 + r * c_stride, 4 * n), "<i4")
        if r < count:
            assert np.array_equal(got, ref[r])
        else:
            assert model.spad_read(0x2000 + r * c_stride, 4 * n) == bytes([0xA5] * (4 * n))


def test_matmul_keep_list_count_above_m():
    model = _model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    model.spad_write(KL_BASE, d.keep_slot(range(5)))
    desc = d.matmul(11, 0, 0x1000, 0x2000, 0x2800, 4, 4, 8, 8, 8, 16, out_fmt="int32",
                    kl=0, kl_tokens=True)
    _run(model, 11, [desc])
    assert [x.status for x in model.log if x.op == "MATMUL"] == [d.ST_DESC_ERR]
    assert model.faults.first_info == 1 << 9  # the keep-list check bit


@pytest.mark.parametrize("hm", ["n", "k", "nk"])
def test_matmul_head_mask(hm):
    rng = np.random.default_rng(50 + len(hm))
    model = _model()
    m, n, k = 6, 16, 32
    head_n, head_k = 4, 8
    a, b, a_stride, b_stride, c_stride = _matmul_setup(rng, model, m, n, k)
    mask = 0b1010
    model.spad_write(KL_BASE, d.keep_slot([], mask))
    model.spad_write(0x2000, bytes([0x5A] * (m * c_stride)))
    desc = d.matmul(12, 0, 0x1000, 0x2000, 0x2800, m, n, k, a_stride, b_stride, c_stride,
                    out_fmt="int32", bias=False, kl=0, kl_heads=True, hm_n="n" in hm,
                    hm_k="k" in hm, head_n=head_n, head_k=head_k)
    assert _run(model, 12, [desc]) == (12, d.ST_OK)
    a64 = a.astype(np.int64)
    if "k" in hm:
        keep_k = np.array([mask >> (kk // head_k) & 1 for kk in range(k)], bool)
        a64 = a64 * keep_k[None, :]
    ref = a64 @ b.astype(np.int64)
    for r in range(m):
        raw = model.spad_read(0x2000 + r * c_stride, 4 * n)
        got = np.frombuffer(raw, "<i4")
        for col in range(n):
            if "n" in hm and not mask >> (col // head_n) & 1:
                assert raw[4 * col:4 * col + 4] == bytes([0x5A] * 4)
            else:
                assert got[col] == ref[r, col]


@pytest.mark.parametrize("name", ["heads_no_hm", "hm_no_heads", "head_n_bad", "head_k_bad",
                                  "conv_heads"])
def test_matmul_head_mask_errors(name):
    model = _model()
    model.faults.sev[d.FLT_DESC] = d.SEV_LOG
    model.spad_write(KL_BASE, d.keep_slot([], 0x3))
    mm = dict(a=0, b=0x1000, c=0x2000, p=0x2800, m=4, n=8, k=16, a_stride=16, b_stride=16,
              c_stride=32, out_fmt="int32")
    desc = {
        "heads_no_hm": d.matmul(13, **mm, kl=0, kl_heads=True),
        "hm_no_heads": d.matmul(13, **mm, kl=0, hm_n=True, head_n=4),
        "head_n_bad": d.matmul(13, **mm, kl=0, kl_heads=True, hm_n=True, head_n=2),
        "head_k_bad": d.matmul(13, **mm, kl=0, kl_heads=True, hm_k=True, head_k=4),
        "conv_heads": d.conv(13, 0, 0x1000, 0x2000, 0x2800, n=4, cin=8, batch=1, oh=2, ow=2,
                             kh=1, kw=1, a_stride=16, b_stride=8, c_stride=8, img_stride=32,
                             c_pitch=8, kl=0, kl_heads=True),
    }[name]
    _run(model, 13, [desc])
    assert [x.status for x in model.log if x.op in ("MATMUL", "CONV")] == [d.ST_DESC_ERR]
    assert model.faults.first_info == 1 << 8  # check bit 8: reserved and keep-list rules


def test_select_then_gather_then_matmul_in_one_job():
    """The reader after the writer of a slot sees the new list (implicit
    hazard), whatever the issue classes."""
    rng = np.random.default_rng(77)
    model = _model()
    t = 32
    scores = rng.random(t).astype(np.float32)
    model.spad_write(0x2C00, _f32(scores))
    mem = rng.integers(0, 256, t * 16).astype(np.uint8)
    model.write(0x8000, mem.tobytes())
    body = [d.imp_clear(14, t, 1), d.imp_add(14, 0x2C00, 0, t), d.select(14, 6, 9),
            d.dma(14, 2, "rd", 0x8000, 0x0000, 16, rows=t, mem_rs=16, spad_rs=16, gather=True,
                  kl=6, kl_tokens=True)]
    assert _run(model, 14, body) == (14, d.ST_OK)
    kept = ref_select(scores.view(np.uint32), np.ones(t, bool), 9)
    got = np.frombuffer(model.spad_read(0, 16 * 9), np.uint8).reshape(9, 16)
    assert np.array_equal(got, mem.reshape(t, 16)[kept])


# ---------------------------------------------------------------------------
# HM_N: HEAD_MASK bits of heads without output columns, every head pruned
# ---------------------------------------------------------------------------

HM_A, HM_B, HM_P, HM_C = 0x0000, 0x0800, 0x0C00, 0x1000  # scratchpad layout
HM_FILL = 0x6B  # output-region fill that a column not written keeps
CONFIGS = {"smallcell": nh_model.ModelConfig.smallcell, "macrocell": nh_model.ModelConfig.macrocell}


def _hm_model(cfg_name):
    return _model(CONFIGS[cfg_name](mem_size=4 << 20))


def _hm_case(model, rng, m, n, k, mask, count=None, hm_k=False, b_zp_nonzero=False):
    """A keep-list slot (COUNT ``count`` rows 0.. or none, HEAD_MASK ``mask``)
    and one INT32 MATMUL with HM_N (HEAD_N = ARRAY_COLS) and, with ``hm_k``,
    HM_K (HEAD_K = 8); returns (A, B [K][N], C stride, descriptor)."""
    cols = model.cfg.array_cols
    a = rng.integers(0, 256, (m, k)).astype(np.uint8)
    b = rng.integers(-128, 128, (k, n)).astype(np.int8)
    a_st = b_st = (k + 7) // 8 * 8
    c_st = (4 * n + 7) // 8 * 8
    for r in range(m):
        model.spad_write(HM_A + r * a_st, a[r].tobytes())
    for c in range(n):
        model.spad_write(HM_B + c * b_st, b[:, c].tobytes())
    model.spad_write(HM_P, d.param_records([0] * n, 0, 0, 0))
    model.spad_write(KL_BASE, d.keep_slot(range(count or 0), mask))
    model.spad_write(HM_C, bytes([HM_FILL] * (m * c_st)))
    desc = d.matmul(21, HM_A, HM_B, HM_C, HM_P, m, n, k, a_st, b_st, c_st, out_fmt="int32",
                    bias=False, kl=0, kl_tokens=count is not None, kl_heads=True, hm_n=True,
                    hm_k=hm_k, head_n=cols, head_k=8 if hm_k else 0)
    return a, b, c_st, desc


def _hm_expect(model, a, b, c_st, mask, rows, hm_k):
    """Rows below ``rows`` of the kept heads' columns hold the NumPy sums
    (over the kept K ranges with ``hm_k``); every other output byte keeps
    the fill."""
    m, k = a.shape
    n = b.shape[1]
    head_n = model.cfg.array_cols
    a64 = a.astype(np.int64)
    if hm_k:
        a64 = a64 * np.array([mask >> (kk // 8) & 1 for kk in range(k)], bool)[None, :]
    ref = a64 @ b.astype(np.int64)
    ref = ((ref + (1 << 31)) % (1 << 32)) - (1 << 31)
    for r in range(m):
        raw = model.spad_read(HM_C + r * c_st, 4 * n)
        got = np.frombuffer(raw, "<i4")
        for col in range(n):
            if r < rows and mask >> (col // head_n) & 1:
                assert got[col] == ref[r, col], (r, col)
            else:
                assert raw[4 * col:4 * col + 4] == bytes([HM_FILL] * 4), (r, col)


@pytest.mark.parametrize("cfg_name", ["smallcell", "macrocell"])
@pytest.mark.parametrize("variant", ["plain", "tokens", "hm_k"])
def test_matmul_head_mask_bits_without_columns(cfg_name, variant):
    """HM_N: a HEAD_MASK bit of a head without output columns (h*HEAD_N >=
    N) is ignored: HEAD_MASK 0x0005 over N = 2*HEAD_N (head 0 kept, head 1
    pruned, bit 2 set) computes and writes head 0's columns only, exactly as
    HEAD_MASK 0x0001, with KL_TOKENS and with HM_K too (K = 2*HEAD_K, so
    bit 2 names no K range either)."""
    outputs = []
    for mask in (0x0005, 0x0001):
        model = _hm_model(cfg_name)
        rows_cfg, cols = model.cfg.array_rows, model.cfg.array_cols
        rng = np.random.default_rng(0x28 + len(variant))
        m = rows_cfg if variant != "tokens" else rows_cfg + 3
        count = rows_cfg + 1 if variant == "tokens" else None
        k = 16  # two K ranges of 8 with HM_K: bit 2 names no K range either
        a, b, c_st, desc = _hm_case(model, rng, m, 2 * cols, k, mask, count,
                                    hm_k=variant == "hm_k")
        assert _run(model, 21, [desc]) == (21, d.ST_OK)
        assert model.faults.status == 0 and not model.faults.events
        _hm_expect(model, a, b, c_st, mask, m if count is None else count, variant == "hm_k")
        outputs.append(model.spad_read(HM_C, m * c_st))
    assert outputs[0] == outputs[1]


@pytest.mark.parametrize("cfg_name", ["smallcell", "macrocell"])
@pytest.mark.parametrize("mask", [0x0000, 0xFFFC])
def test_matmul_every_head_pruned(cfg_name, mask):
    """HM_N with no kept head that has columns (HEAD_MASK 0, or only bits of
    heads without columns set): the command completes OK, writes nothing
    and raises no fault event."""
    model = _hm_model(cfg_name)
    rng = np.random.default_rng(0x30)
    cols = model.cfg.array_cols
    m = model.cfg.array_rows
    a, b, c_st, desc = _hm_case(model, rng, m, 2 * cols, 16, mask)
    assert _run(model, 21, [desc]) == (21, d.ST_OK)
    assert model.faults.status == 0 and not model.faults.events
    assert model.spad_read(HM_C, m * c_st) == bytes([HM_FILL] * (m * c_st))
