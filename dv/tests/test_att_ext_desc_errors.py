"""Descriptor errors of the attention sequencer's extensions of other units
(attention sequencer page, "Extensions of other units" and "VEC
sub-operations").

Part one sets the DESC fault to log severity; every job has one bad
descriptor, breaking one rule, between a setup and a copy of a known
output region; its completion record carries DESC_ERR and the region keeps
its bytes. Checked against the model: records, the DESC fault count and the
memory image. MATMUL rules: A_GKMAJOR, B_GSTRIDE or ACC_C without GROUPED;
IMP_HEAD without GROUPED with word 14 bit 8 or bit 31 set, with HM_N, with
HM_K (its HEAD_K also sets word 14 bits 31:16) or with INT4 input;
A_GSTRIDE without A_GKMAJOR; A_GKMAJOR with a nibble-plane A; ACC or
ACC_STRIDE not a multiple of 8; reserved mode bits 9 and 15. VEC rules:
ROWS zero or above MAX_HEADS, ATT_FLAG with COLS 2, A_FMT other than INT32,
ATT_P1 with B not INT32 or with OUT_FMT not matching B, ATT_P2 with B or
with a signed output, ATT_INIT outside ATT_P1, ATT_KLIST outside ATT_IMP,
ROW_MASK word bits 31:16 without MANY, word 12 without CAUSAL, word 15
without DELTA, a reserved bit of word 14 (its bit 0, MANY, is a field of
the attention sequencer page's MANY), a misaligned A, P or stride. Then
the legal form of IMP_HEAD without GROUPED (IMP_HIDX in word 14 bits 7:0)
runs in one job: two MATMULs onto heads 1 and 3 after an IMP_CLEAR, the
outputs, the record and the table image against the model. Part two
restores the default severity: a bad MATMUL extension and a bad ATT_P1
each abort their job (ring halted, the fault record of the model).
"""

import dataclasses
import struct

import pyuvm

from env.nh_select_test import NhSelectTest
from env.nh_att_ext_test import f32_bits
from model import nh_desc as D
from model import nh_imp_model
from model import nh_vec_att as VA

CONFIGS = ("smallcell",)
SEED_ATT_EXT_DESC = 0xDE5A

OUT = 0xA00  # the region every job copies out
MM = dict(a=0x800, b=0x900, c=OUT, p=0xB00, m=4, n=2, k=8, a_stride=8, b_stride=8,
          c_stride=8)
G = dict(grouped=True, group_k=4)
I1 = dict(imp_head=True, fp_path=True)
MM_ERRORS = [
    ("A_GKMAJOR without GROUPED", dict(a_gkmajor=True)),
    ("B_GSTRIDE without GROUPED", dict(b_gstride=True)),
    ("ACC_C without GROUPED", dict(acc=0xC00, acc_stride=8)),
    # IMP_HEAD without GROUPED is legal with word 14 bits 31:8 zero, HM_N and
    # HM_K clear and an input other than INT4. HEAD_N 4 is a legal head mask
    # of the smallcell's four columns (and a legal IMP_HIDX); HM_K's HEAD_K
    # sits in word 14 bits 31:16, so that case also breaks the zero rule.
    ("IMP_HEAD without GROUPED, word 14 bit 8", dict(I1, w14=1 << 8)),
    ("IMP_HEAD without GROUPED, word 14 bit 31", dict(I1, w14=1 << 31 | 2)),
    ("IMP_HEAD without GROUPED with HM_N", dict(I1, hm_n=True, head_n=4, kl=1,
                                                kl_heads=True)),
    ("IMP_HEAD without GROUPED with HM_K", dict(I1, hm_k=True, head_k=8, kl=1,
                                                kl_heads=True)),
    ("IMP_HEAD without GROUPED with INT4", dict(I1, in_fmt=D.FMT_INT4)),
    ("A_GSTRIDE without A_GKMAJOR", dict(G, a_gstride=8)),
    ("A_GKMAJOR with A_PLANE", dict(G, a_gkmajor=True, a_plane=1)),
    ("ACC not a multiple of 8", dict(G, acc=0xC04, acc_stride=8)),
    ("ACC_STRIDE not a multiple of 8", dict(G, acc=0xC00, acc_stride=12)),
    ("mode word reserved bit 9", dict(G, mode_rsvd=0x1)),
    ("mode word reserved bit 15", dict(G, mode_rsvd=0x40)),
]
A, P, C, B = 0x800, 0xB80, OUT, 0xC00


def _with(desc, word, value, mask=0xFFFFFFFF):
    w = D.words_of(desc)
    w[word] = (w[word] & ~mask) | value
    return D.raw(w)


def _p1(job, **kw):
    args = dict(a=A, a_stride=64, p=P, fence=True)
    args.update(kw)
    return VA.att_vec(job, "att_p1", 2, 4, **args)


def _p2(job, **kw):
    args = dict(a=A, a_stride=64, p=P, c=C, c_stride=64, fence=True)
    args.update(kw)
    return VA.att_vec(job, "att_p2", 2, 4, **args)


def vec_errors(job, max_heads):
    cw = D.VEC_CTRL_WORD
    with_b = dict(b=B, b_stride=64, c=C, c_stride=64)
    return [
        ("ATT_P1 ROWS zero", VA.att_vec(job, "att_p1", 0, 4, a=A, a_stride=64, p=P)),
        ("ATT_P1 ROWS above MAX_HEADS", VA.att_vec(job, "att_p1", max_heads + 1, 4, a=A,
                                                   a_stride=64, p=P)),
        ("ATT_FLAG COLS 2", VA.att_vec(job, "att_flag", 2, 2, p=P)),
        ("ATT_P1 A_FMT FP32", _with(_p1(job), cw, D.VF_FP32 << 8, 0x3 << 8)),
        ("ATT_P1 B_FMT FP32", _with(_p1(job, **with_b), cw, D.VF_FP32 << 10, 0x3 << 10)),
        ("ATT_P1 with B, OUT_FMT INT8", _with(_p1(job, **with_b), cw, 0, 0x3 << 12)),
        ("ATT_P2 with B_MODE 1", _with(_p2(job), cw, 1 << 17, 0x3 << 17)),
        ("ATT_P2 OUT_SIGNED", _with(_p2(job), cw, 1 << 16, 1 << 16)),
        ("ATT_INIT on ATT_P2", _with(_p2(job), cw, 1 << 22, 1 << 22)),
        ("ATT_KLIST on ATT_P1", _with(_p1(job), cw, 1 << 23, 1 << 23)),
        ("ROW_MASK word bit 16", _with(_p1(job), 13, 1 << 16, 1 << 16)),
        ("word 12 nonzero", _with(_p1(job), 12, 1)),
        # Word 14 bit 0 is MANY, a legal field; bits 15:4 are reserved.
        ("word 14 reserved bit 4", _with(_p1(job), 14, 1 << 4)),
        ("word 15 nonzero", _with(_p1(job), 15, 1)),
        ("A not a multiple of 8", _p1(job, a=A + 4)),
        ("A stride not a multiple of 8", _p1(job, a_stride=60)),
        ("P not a multiple of 8", _p1(job, p=P + 4)),
        ("ATT_P2 C stride not a multiple of 8", _p2(job, c_stride=60)),
    ]


@pyuvm.test()
class TestAttExtDescErrors(NhSelectTest):
    """MATMUL extension and VEC sub-operation descriptor errors."""

    SEED = SEED_ATT_EXT_DESC
    CYCLE_LIMIT = 400_000
    RING_SIZES = (32, 16)

    def make_model(self):
        model = super().make_model()
        model.cfg = dataclasses.replace(model.cfg, vector_ops=True)
        return model

    def bad_descriptors(self, job):
        out = []
        for name, kw in MM_ERRORS:
            kw = dict(MM, **kw)
            w14 = kw.pop("w14", None)
            desc = D.matmul(job, **kw, fence=True)
            out.append((name, desc if w14 is None else _with(desc, 14, w14)))
        return out + vec_errors(job, self.cfg.max_heads)

    def setup_body(self, job):
        recs = D.param_records([7, -9], [1 << 29, 1 << 29], [3, 3], [0, 0])
        return [self.bytes_in(job, 2, self.fill_random(0x200), 0x800),
                self.bytes_in(job, 3, recs, 0xB00),
                self.bytes_in(job, 0, self.fill_random(0x40), OUT),
                self.bytes_in(job, 1, self.fill_random(0x80), 0xB80),
                D.fence(job)]

    async def imp_head_one(self):
        """The legal form: IMP_HEAD without GROUPED, IMP_HIDX 1 and then 3,
        after an IMP_CLEAR; the outputs, the completion record and the
        table image copied out match the model (each column's sum onto the
        one head, columns ascending)."""
        job = 0x5F
        n, m, k = MM["n"], MM["m"], MM["k"]
        scale = [f32_bits(2.0 ** -7), f32_bits(-(2.0 ** -6))]
        recs = b"".join(struct.pack("<iIBB6x", 0, s, 0, 3) for s in scale)
        cmds = [D.matmul(job, **dict(MM, c=OUT + 0x20 * i), imp_head=True, fp_path=True,
                         imp_hidx=h, fence=True) for i, h in enumerate((1, 3))]
        out, _ = self.spad_out(job, 2, OUT, 0x40, fence=True)
        img, img_mem = self.image_out(job, 1, fence=True)
        body = (self.setup_body(job) + [self.bytes_in(job, 3, recs, MM["p"]),
                                        D.imp_clear(job, self.cfg.max_tokens, self.cfg.max_heads),
                                        D.fence(job)]
                + cmds + [out, D.imp_store(job, self.img_addr, fence=True), img])
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        self.logger.info(f"job {job:#x}: IMP_HEAD without GROUPED, IMP_HIDX 1 and 3, "
                         f"{m}x{n}x{k}")
        await self.wait_ring(0)
        await self.wait_quiet(16)
        self.model.run()
        exp = next((r.status for r in self.model.records if r.addr == rec), None)
        self.sb.expect(exp == D.ST_OK, f"IMP_HEAD without GROUPED: model status {exp}, "
                       "expected OK")
        self.check_record(rec, job, D.ST_OK)
        self.check_memory("memory after IMP_HEAD without GROUPED")
        heads_off = nh_imp_model.IMG_HDR + self.cfg.max_tokens // 8
        table = self.model.read(img_mem + heads_off, 4 * self.cfg.max_heads)
        heads = struct.unpack(f"<{self.cfg.max_heads}I", table)
        self.sb.expect(heads[1] != 0 and heads[3] != 0 and heads[0] == 0 and heads[2] == 0,
                       f"IMP_HEAD without GROUPED: the model's head table {heads} does not "
                       "update exactly heads 1 and 3")

    async def body(self):
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        names = [name for name, _ in self.bad_descriptors(0)]
        jobs = []
        for i, name in enumerate(names):
            job = 0x30 + i
            bad = self.bad_descriptors(job)[i][1]
            out, _ = self.spad_out(job, 2, OUT, 0x40, fence=True)
            state, _ = self.spad_out(job, 3, 0xB80, 0x80, fence=True)
            descs, rec = self.builder.job(job, self.setup_body(job) + [bad, out, state])
            await self.submit(0, descs)
            self.logger.info(f"job {job:#x}: {name}")
            await self.wait_ring(0)
            await self.wait_quiet(16)
            self.model.run()
            exp = next((r.status for r in self.model.records if r.addr == rec), None)
            self.sb.expect(exp == D.ST_DESC_ERR, f"'{name}': model status {exp}, the case "
                           "expects DESC_ERR")
            self.check_memory(f"memory after the job with '{name}'")
            jobs.append((name, job, rec))
        for name, job, rec in jobs:
            if not self.check_record(rec, job, D.ST_DESC_ERR):
                self.logger.error(f"case '{name}'")
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        exp_count = self.model.reg_read(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        self.sb.expect(count == exp_count, f"DESC fault count {count}, model {exp_count}")
        await self.check_ring_regs()
        await self.imp_head_one()

        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.clear_faults()
        for i in (names.index("ACC_C without GROUPED"), names.index("ATT_KLIST on ATT_P1")):
            job = 0x60 + i
            bad = self.bad_descriptors(job)[i][1]
            descs, _ = self.builder.job(job, self.setup_body(job) + [bad])
            await self.submit(0, descs)
            self.logger.info(f"job {job:#x} at abort severity: {names[i]}")
            _, state = await self.wait_ring(0)
            await self.wait_quiet(16)
            self.sb.expect(state == D.RING_ST_HALTED, f"'{names[i]}': ring state {state}, "
                           "the abort halts it")
            await self.check_ring_regs()
            await self.check_fault_record(f"fault record of '{names[i]}'")
            self.check_memory(f"memory after the aborted job with '{names[i]}'")
            await self.clear_faults()
            await self.restart_ring(0)
            self.model.run()
        self.check_memory("memory at the end")
