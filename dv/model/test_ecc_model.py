"""Self-tests of the model's double-bit errors (pytest): a poisoned word
read by a DMA store, by the ACC_C partial read of a grouped MATMUL, and
at the default severities by the operand sequencer (A, B), the vector
unit (parameter record, ACC_C partial, VEC operand, function-table image),
the SELECT engine (IMP_LOAD image, IMP_ADD values) and the attention
sequencer (slot header, parameter record words), against the
expectations of Fault sources ("Info field") and the architecture
("Scratchpad") written out by hand."""

import dataclasses
import struct
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import nh_desc as d  # noqa: E402
from model import nh_attn_model as am  # noqa: E402
from model import nh_ecc, nh_model, nh_vec  # noqa: E402
from model.nh_checks import NotModelled  # noqa: E402

RING_BASE = 0x0010_0000
REC_BASE = 0x0020_0000
SRC = 0x0030_0000
DST = 0x0031_0000
SPAD = 0x400
WORD = 133  # byte 0x428 of the scratchpad
NBYTES = 512
SEED_ECC_MODEL = 0xECC0


def sev0(dbe, poison):
    word = d.SEV0_RESET & ~(0x3 << (2 * d.FLT_SPAD_DBE)) & ~(0x3 << (2 * d.FLT_POISON))
    return word | dbe << (2 * d.FLT_SPAD_DBE) | poison << (2 * d.FLT_POISON)


def new_model():
    return nh_model.NpuModel(nh_model.ModelConfig.smallcell(mem_size=4 << 20))


def run(model, jobs):
    view = d.Ring(RING_BASE, 64)
    model.setup_ring(0, view.base, 64)
    descs = []
    for job, body, rec in jobs:
        descs += [d.job_begin(job)] + list(body) + [d.job_end(job, rec)]
    model.doorbell(0, view.push(model, descs))
    model.run()


def record(model, addr):
    return struct.unpack("<II", model.read(addr, 8))


def dma_case(dbe_sev, poison_sev):
    rng = np.random.default_rng(SEED_ECC_MODEL)
    model = new_model()
    src = rng.integers(0, 256, NBYTES, dtype=np.uint8).tobytes()
    old = rng.integers(0, 256, NBYTES, dtype=np.uint8).tobytes()
    model.write(SRC, src)
    model.write(DST, old)
    model.reg_write(d.REG_FLT_SEV0, sev0(dbe_sev, poison_sev))
    model.reg_write(d.REG_INJ_ADDR, WORD)
    model.reg_write(d.REG_INJ_CTRL, 0x5 | 3 << 8 | 40 << 16)
    run(model, [(1, [d.dma(1, 0, "rd", SRC, SPAD, NBYTES), d.fence(1)], REC_BASE),
                (2, [d.dma(2, 1, "wr", DST, SPAD, NBYTES), d.fence(2)], REC_BASE + 16)])
    return model, src, old


@pytest.mark.parametrize("dbe_sev,poison_sev", [(1, 1), (0, 1), (0, 0)])
def test_dma_store_of_a_poisoned_word(dbe_sev, poison_sev):
    model, src, old = dma_case(dbe_sev, poison_sev)
    fm = model.faults
    assert fm.status == 1 << d.FLT_SPAD_DBE | 1 << d.FLT_POISON
    assert fm.counts[d.FLT_SPAD_DBE] == 1 and fm.counts[d.FLT_POISON] == 1
    assert model.reg_read(d.REG_ECC_DBE_COUNT) == 1
    events = [(e.src, e.job, e.info) for e in fm.events]
    # The 512-byte store splits into bursts of 16 beats (128 bytes): byte
    # 0x28 of the region is in the first one.
    assert events == [(d.FLT_SPAD_DBE, 2, nh_ecc.dbe_info(d.SC_DMA, WORD)),
                      (d.FLT_POISON, 2, DST)]
    assert record(model, REC_BASE) == (1, d.ST_OK)
    off = WORD * 8 - SPAD
    if dbe_sev == 0 and poison_sev == 0:
        assert record(model, REC_BASE + 16) == (2, d.ST_POISON)
        assert model.read(DST + off, 8) == old[off:off + 8]
        assert model.read(DST, off) == src[:off]
        assert model.read(DST + off + 8, NBYTES - off - 8) == src[off + 8:]
        assert model.mem_care(DST, DST + NBYTES).all()
    else:
        assert model.rings[0].halted
        assert record(model, REC_BASE + 16) == (0, 0)
        assert not model.mem_care(DST, DST + NBYTES).any()


def test_clean_write_clears_the_poison():
    model, _, _ = dma_case(0, 0)
    assert model.ecc.poisoned == {WORD}
    run(model, [(3, [d.dma(3, 0, "rd", SRC, SPAD, NBYTES), d.fence(3)], REC_BASE + 32)])
    assert not model.ecc.active


def test_single_bit_injection_is_not_modelled():
    model = new_model()
    with pytest.raises(NotModelled):
        model.reg_write(d.REG_INJ_CTRL, 0x1)


def test_acc_c_partial_poison():
    rows, cols = 4, 4
    rng = np.random.default_rng(SEED_ECC_MODEL + 1)
    model = new_model()
    m, n, gk = 2 * rows, cols, 8
    a_sp, b_sp, p_sp, acc_sp, c_sp = 0x000, 0x200, 0x300, 0x400, 0x600
    a = rng.integers(0, 256, m * n * gk, dtype=np.uint8).tobytes()
    b = rng.integers(0, 256, n * gk, dtype=np.uint8).tobytes()
    recs = d.param_records([0] * n, [1 << 30] * n, [20] * n, [0] * n)
    part = rng.integers(0, 256, m * 4 * n, dtype=np.uint8).tobytes()
    base = 0x0030_0000
    body = []
    for i, (sp, data) in enumerate(((a_sp, a), (b_sp, b), (p_sp, recs), (acc_sp, part))):
        model.write(base + 0x1000 * i, data)
        body.append(d.dma(1, i, "rd", base + 0x1000 * i, sp, len(data)))
    body.append(d.fence(1))
    body.append(d.matmul(1, a_sp, b_sp, c_sp, p_sp, m, n, n * gk, n * gk, 0, 8,
                         grouped=True, group_k=gk, acc=acc_sp, acc_stride=4 * n,
                         fence=True))
    body.append(d.dma(1, 0, "wr", 0x0038_0000, c_sp, 8 * m, fence=True))
    model.reg_write(d.REG_FLT_SEV0, sev0(0, 0))
    model.ecc_inject(acc_sp // 8)
    run(model, [(1, body, REC_BASE)])
    fm = model.faults
    events = [(e.src, e.info) for e in fm.events]
    assert events == [(d.FLT_SPAD_DBE, nh_ecc.dbe_info(d.SC_VEC, acc_sp // 8)),
                      (d.FLT_POISON, acc_sp)]
    assert record(model, REC_BASE) == (1, d.ST_POISON)
    care = model.mem_care(0x0038_0000, 0x0038_0000 + 8 * m).reshape(m, 8)
    # The outputs of tile 0 (rows 0..3) are not determined, those of tile 1
    # are, and so are the bytes the MATMUL does not write.
    assert not care[:rows, :n].any() and care[rows:, :n].all() and care[:, n:].all()


def consumer_case(kind):
    """A load job with the injection armed on one word, then a job whose
    one command reads it, at the default severities. Returns (model,
    poisoned word, client)."""
    rng = np.random.default_rng(SEED_ECC_MODEL + 2)
    cfg = nh_model.ModelConfig.smallcell(mem_size=4 << 20)
    model = nh_model.NpuModel(dataclasses.replace(cfg, vector_ops=True))
    m, n, k = 4, 4, 16
    a_sp, b_sp, p_sp, c_sp, acc_sp = 0x000, 0x200, 0x300, 0x600, 0x400
    recs = d.param_records([5] * n, [1 << 30] * n, [20] * n, [3] * n)
    if kind == "cvt":
        data = [(a_sp, rng.integers(0, 256, 4 * 16, dtype=np.uint8).tobytes())]
        word, client = (a_sp + 32) // 8, d.SC_VEC
        cmd = nh_vec.vec(2, "cvt", 4, 16, a_sp, 16, c_sp, 64, a_fmt="int8", out_fmt="fp32")
    elif kind == "acc_c":
        gk = 8
        data = [(a_sp, rng.integers(0, 256, m * n * gk, dtype=np.uint8).tobytes()),
                (b_sp, rng.integers(0, 256, n * gk, dtype=np.uint8).tobytes()),
                (p_sp, recs), (acc_sp, rng.integers(0, 256, m * 4 * n, dtype=np.uint8).tobytes())]
        word, client = acc_sp // 8, d.SC_VEC
        cmd = d.matmul(2, a_sp, b_sp, c_sp, p_sp, m, n, n * gk, n * gk, 0, 8, grouped=True,
                       group_k=gk, acc=acc_sp, acc_stride=4 * n)
    else:
        data = [(a_sp, rng.integers(0, 256, m * k, dtype=np.uint8).tobytes()),
                (b_sp, rng.integers(0, 256, n * k, dtype=np.uint8).tobytes()), (p_sp, recs)]
        word, client = {"a": ((a_sp + k) // 8, d.SC_OPA), "b": ((b_sp + 2 * k + 8) // 8, d.SC_OPB),
                        "p": (p_sp // 8, d.SC_VEC)}[kind]
        cmd = d.matmul(2, a_sp, b_sp, c_sp, p_sp, m, n, k, k, k, 8)
    body = []
    for i, (sp, blob) in enumerate(data):
        model.write(SRC + 0x1000 * i, blob)
        body.append(d.dma(1, i, "rd", SRC + 0x1000 * i, sp, len(blob)))
    body.append(d.fence(1))
    model.reg_write(d.REG_INJ_ADDR, word)
    model.reg_write(d.REG_INJ_CTRL, 0x5 | 3 << 8 | 40 << 16)
    run(model, [(1, body, REC_BASE),
                (2, [cmd, d.dma(2, 1, "wr", DST, c_sp, 64, fence=True)], REC_BASE + 16)])
    return model, word, client


@pytest.mark.parametrize("kind", ["a", "b", "p", "acc_c", "cvt"])
def test_consumer_poison_at_default_severities(kind):
    """SPAD_DBE's abort comes first; the consumer's POISON is still raised
    with the word's byte address (Fault sources, "Info field")."""
    model, word, client = consumer_case(kind)
    fm = model.faults
    events = [(e.src, e.job, e.info) for e in fm.events]
    assert events == [(d.FLT_SPAD_DBE, 2, nh_ecc.dbe_info(client, word)),
                      (d.FLT_POISON, 2, 8 * word)]
    assert fm.status == 1 << d.FLT_SPAD_DBE | 1 << d.FLT_POISON
    assert model.reg_read(d.REG_ECC_DBE_COUNT) == 1
    assert model.rings[0].halted
    assert record(model, REC_BASE + 16) == (0, 0)
    assert not model.mem_care(DST, DST + 64).any()


def table_consumer_case(kind, pos, sev=(1, 1)):
    """The consumers that the SELECT engine, the vector unit's table load
    and the attention sequencer add: job 1 brings the data in, the
    injection is armed on the target word, job 2 writes that word (it is
    stored poisoned) and runs its consumer. ``kind``: 'ftab' (regions 0
    and 1 from 0x0, image word ``pos``), 'imp_load' (image at 0x0, word
    ``pos``), 'imp_add' (64 token values from 0x0, value word ``pos``),
    'attn' (``pos`` 'slot', 'w0' or 'w1'). Returns (model, word,
    client)."""
    rng = np.random.default_rng(SEED_ECC_MODEL + 3)
    model = new_model()
    model.reg_write(d.REG_FLT_SEV0, sev0(*sev))
    data = rng.integers(0, 256, 0x2000, dtype=np.uint8)
    cmds = []
    client = d.SC_SEL
    if kind == "ftab":
        word, client = pos, d.SC_VEC
        cmds = [nh_vec.ftab_load(2, 0x3, 0x0)]
    elif kind == "imp_load":
        cfg = model.cfg
        img = bytearray(d.image_bytes(cfg.max_tokens, cfg.max_heads))
        img[0:4] = bytes([cfg.max_tokens & 0xFF, cfg.max_tokens >> 8, cfg.max_heads, 0])
        data[:len(img)] = np.frombuffer(bytes(img), dtype=np.uint8)
        word = pos
        cmds = [d.imp_load(2, 0x0)]
    elif kind == "imp_add":
        data[:256] = np.frombuffer(np.float32(rng.random(64)).tobytes(), dtype=np.uint8)
        word = pos
        cmds = [d.imp_clear(2, 256, 4), d.imp_add(2, 0x0, 0, 64)]
    else:
        model.reg_write(d.REG_KL_BASE, 0x3000)
        model.reg_write(d.REG_KL_SHIFT, 9)
        slot = d.keep_slot([1, 2, 5, 6])
        data[0x200:0x210] = np.frombuffer(d.attn_params(0.01, 0.0, 1.0 / 255), dtype=np.uint8)
        word = {"slot": 0x3000 // 8, "w0": 0x200 // 8, "w1": 0x208 // 8}[pos]
        cmds = [d.attn(2, 1, 16, 8, 0x300, 0x400, 16, SRC + 0x4000, SRC + 0x5000, 0x1000,
                       0x200, kl=0, kl_tokens=True)]
    model.write(SRC, data.tobytes())
    body = [d.dma(1, 0, "rd", SRC, 0x0, 0x2000)]
    if kind == "attn":
        model.write(SRC + 0x3000, slot)
        body.append(d.dma(1, 1, "rd", SRC + 0x3000, 0x3000, len(slot)))
        # The function-table regions the command uses (contents unused).
        body += [d.fence(1), nh_vec.ftab_load(1, am.REGIONS_USED, 0x1000)]
    body.append(d.fence(1))
    run(model, [(1, body, REC_BASE)])
    model.reg_write(d.REG_INJ_ADDR, word)
    model.reg_write(d.REG_INJ_CTRL, 0x5 | 3 << 8 | 40 << 16)
    src = SRC + 0x3000 if word == 0x3000 // 8 else SRC + 8 * word
    run(model, [(2, [d.dma(2, 2, "rd", src, 8 * word, 8), d.fence(2)] + cmds + [d.fence(2)],
                 REC_BASE + 16)])
    return model, word, client


@pytest.mark.parametrize("kind,pos", [("ftab", 0), ("ftab", 77), ("ftab", 127),
                                      ("imp_load", 0), ("imp_load", 70), ("imp_load", 135),
                                      ("imp_add", 0), ("imp_add", 31),
                                      ("attn", "slot"), ("attn", "w0"), ("attn", "w1")])
def test_table_consumer_poison_at_default_severities(kind, pos):
    """FTAB_LOAD, IMP_LOAD, IMP_ADD and the ATTN slot header and parameter
    reads: SPAD_DBE of the reading client, then the consumer's POISON with
    the word's byte address, the job aborted."""
    model, word, client = table_consumer_case(kind, pos)
    fm = model.faults
    events = [(e.src, e.job, e.info) for e in fm.events]
    assert events == [(d.FLT_SPAD_DBE, 2, nh_ecc.dbe_info(client, word)),
                      (d.FLT_POISON, 2, 8 * word)]
    assert fm.status == 1 << d.FLT_SPAD_DBE | 1 << d.FLT_POISON
    assert model.reg_read(d.REG_ECC_DBE_COUNT) == 1
    assert model.rings[0].halted
    assert record(model, REC_BASE + 16) == (0, 0)


def test_ftab_load_poison_at_log():
    """At log severity a poisoned image word ends the load with POISON and
    its regions stay not loaded: a later EXP finds them missing (FTAB)."""
    model, word, _ = table_consumer_case("ftab", 5, sev=(0, 0))
    assert record(model, REC_BASE + 16) == (2, d.ST_POISON)
    assert model.ftab.loaded[:2] == [False, False]
    assert [(e.src, e.info) for e in model.faults.events] == [
        (d.FLT_SPAD_DBE, nh_ecc.dbe_info(d.SC_VEC, word)), (d.FLT_POISON, 8 * word)]


def test_imp_add_poison_at_log_applies_the_values_before():
    """At log severity an IMP_ADD with value word 10 poisoned applies the
    20 values of words 0..9 and nothing after them."""
    model, _, _ = table_consumer_case("imp_add", 10, sev=(0, 0))
    assert record(model, REC_BASE + 16) == (2, d.ST_POISON)
    values = np.frombuffer(model.spad_read(0x0, 256), dtype="<u4")
    assert np.array_equal(model.imp.tok[:20], values[:20])
    assert not model.imp.tok[20:].any()
