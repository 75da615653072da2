"""Descriptor errors and FTAB status of the vector unit's attention
sub-operations ATT_P1, ATT_FLAG, ATT_P2 and ATT_IMP (attention sequencer
page, "VEC sub-operations"; vector unit page, the table of token
completions), against the model.

DESC and FTAB log only, so that every job runs. A first job brings the
operands in (INT32 scores, a state buffer, a P buffer and a keep list, all
random); each case is then one job of its own: the failing VEC, then fenced
copies of the state and P buffers to memory, so that the memory image
comparison with the model shows that nothing was written. For every case
the record's status is the one listed here and the model's, the fault
record (cleared before the job) is the model's, and its ``flt_info`` low
bits are the page's: DESC the opcode 0x30 in bits 7:0; FTAB the missing
regions in bits 3:0 and OP in bits 15:8.

* FTAB, the function table not loaded after reset: ATT_P1 (EXP2 missing),
  ATT_P2 and ATT_IMP (EXP2 and RECIP missing); ATT_FLAG needs no region and
  completes OK. With EXP2 alone loaded: ATT_P2 and ATT_IMP (RECIP missing),
  ATT_P1 OK. Then RECIP is loaded too.
* DESC, each of the four operations: nonzero w12, w14 or w15; a ROW_MASK
  word with a bit of 31:16 set; ROWS 0 and ROWS above MAX_HEADS; ATT_INIT
  where it is not listed (ATT_FLAG, ATT_P2, ATT_IMP) and ATT_KLIST where it
  is not listed (ATT_P1, ATT_FLAG, ATT_P2); A_FMT FP32 or INT8 instead of
  INT32 (ATT_P1, ATT_P2, ATT_IMP); A, P, C, B or a stride not a multiple of
  8; ATT_FLAG with COLS 2; ATT_P1 with B_MODE 1 and B_FMT or OUT_FMT not
  INT32; ATT_P2 with OUT_SIGNED 1.
* Last, the four operations legal (ATT_P1 with ATT_INIT, ATT_FLAG, ATT_P2,
  ATT_IMP with ATT_KLIST after an IMP_CLEAR) complete OK with the model's
  state, P buffer and token table.
"""

import numpy as np
import pyuvm

from env.nh_att_ext_test import NhAttExtTest, f32_bits
from env.nh_vec_test import image_words
from model import nh_desc as D
from model import nh_vec
from model import nh_vec_att as VA

CONFIGS = ("smallcell",)
SEED_VEC_ATT_ERRORS = 0x7EA8
STRIDE = 64  # bytes between score rows (16 positions)
COLS = 12
EXP2 = 1 << nh_vec.R_EXP2
RECIP = 1 << nh_vec.R_RECIP


def patch(desc, word, value=None, bits=None, field=None):
    """``desc`` with word ``word`` set to ``value``, or with ``bits`` set in
    it, or with the field ``field`` = (range, value)."""
    w = D.words_of(desc)
    if value is not None:
        w[word] = value
    if bits is not None:
        w[word] |= bits
    if field is not None:
        D.set_field(w, word, field[0], field[1])
    return D.raw(w)


@pyuvm.test()
class TestVecAttErrors(NhAttExtTest):
    """ATT_* descriptor errors and FTAB status, each in a job of its own."""

    SEED = SEED_VEC_ATT_ERRORS
    CYCLE_LIMIT = 900_000
    RING_SIZES = (32, 16)

    def legal(self, job, op):
        """A legal descriptor of ``op`` over the test's buffers."""
        rows = self.cfg.max_heads
        scale = f32_bits(1.0 / 2500.0)
        if op == "att_p1":
            return VA.att_vec(job, op, rows, COLS, a=self.SA, a_stride=STRIDE, p=self.STATE,
                              scale=scale, row_mask=0xFFFF, init=True, fence=True)
        if op == "att_flag":
            return VA.att_vec(job, op, rows, 1, p=self.STATE, scale=f32_bits(1.5),
                              row_mask=0xFFFF, fence=True)
        if op == "att_p2":
            return VA.att_vec(job, op, rows, COLS, a=self.SA, a_stride=STRIDE, p=self.STATE,
                              scale=scale, row_mask=0xFFFF, c=self.SC, c_stride=16, fence=True)
        return VA.att_vec(job, op, rows, COLS, a=self.SA, a_stride=STRIDE, p=self.STATE,
                          scale=scale, row_mask=0xFFFF, b=self.slot_addr(2) + D.KL_HDR_BYTES,
                          klist=True, fence=True)

    def desc_cases(self, job):
        """(name, descriptor) of every descriptor error."""
        cw = D.VEC_CTRL_WORD
        rows_hi = self.cfg.max_heads + 1
        out = []
        for op in ("att_p1", "att_flag", "att_p2", "att_imp"):
            ok = self.legal(job, op)
            out += [
                (f"{op} w12 nonzero", patch(ok, 12, value=1)),
                (f"{op} w14 nonzero", patch(ok, 14, value=0x100)),
                (f"{op} w15 nonzero", patch(ok, 15, value=1 << 31)),
                (f"{op} ROW_MASK word bit 16", patch(ok, D.VEC_ROW_MASK_WORD, bits=1 << 16)),
                (f"{op} ROW_MASK word bit 31", patch(ok, D.VEC_ROW_MASK_WORD, bits=1 << 31)),
                (f"{op} ROWS 0", patch(ok, D.VEC_SIZE_WORD, field=(D.VEC_ROWS, 0))),
                (f"{op} ROWS above MAX_HEADS",
                 patch(ok, D.VEC_SIZE_WORD, field=(D.VEC_ROWS, rows_hi))),
                (f"{op} P not a multiple of 8", patch(ok, D.VEC_P_ADDR_WORD,
                                                      value=self.STATE + 4)),
            ]
            if op != "att_p1":
                out.append((f"{op} ATT_INIT", patch(ok, cw, field=(D.VEC_ATT_INIT, 1))))
            if op != "att_imp":
                out.append((f"{op} ATT_KLIST", patch(ok, cw, field=(D.VEC_ATT_KLIST, 1))))
            if op != "att_flag":
                out += [
                    (f"{op} A_FMT FP32", patch(ok, cw, field=(D.VEC_A_FMT, D.VF_FP32))),
                    (f"{op} A_FMT INT8", patch(ok, cw, field=(D.VEC_A_FMT, D.VF_INT8))),
                    (f"{op} A not a multiple of 8", patch(ok, D.VEC_A_ADDR_WORD,
                                                          value=self.SA + 4)),
                    (f"{op} A stride not a multiple of 8",
                     patch(ok, D.VEC_A_STRIDE_WORD, value=STRIDE + 4)),
                ]
        flag = self.legal(job, "att_flag")
        p2 = self.legal(job, "att_p2")
        imp = self.legal(job, "att_imp")
        p1b = VA.att_vec(job, "att_p1", 1, COLS, a=self.SA, a_stride=STRIDE, p=self.STATE,
                         scale=f32_bits(1.0 / 2500.0), row_mask=1, init=True, b=self.SB,
                         b_stride=STRIDE, c=self.SA, c_stride=STRIDE, fence=True)
        out += [
            ("att_flag COLS 2", patch(flag, D.VEC_SIZE_WORD, field=(D.VEC_COLS, 2))),
            ("att_p1 B_MODE 1 with B_FMT FP32",
             patch(p1b, D.VEC_CTRL_WORD, field=(D.VEC_B_FMT, D.VF_FP32))),
            ("att_p1 B_MODE 1 with OUT_FMT INT8",
             patch(p1b, D.VEC_CTRL_WORD, field=(D.VEC_OUT_FMT, D.VF_INT8))),
            ("att_p1 B not a multiple of 8", patch(p1b, D.VEC_B_ADDR_WORD, value=self.SB + 4)),
            ("att_p1 C stride not a multiple of 8",
             patch(p1b, D.VEC_C_STRIDE_WORD, value=STRIDE + 4)),
            ("att_p2 C not a multiple of 8", patch(p2, D.VEC_C_ADDR_WORD, value=self.SC + 4)),
            ("att_p2 C stride not a multiple of 8", patch(p2, D.VEC_C_STRIDE_WORD, value=20)),
            ("att_p2 OUT_SIGNED 1", patch(p2, D.VEC_CTRL_WORD, field=(D.VEC_OUT_SIGNED, 1))),
            ("att_imp keep list not a multiple of 8",
             patch(imp, D.VEC_B_ADDR_WORD, value=self.slot_addr(2) + D.KL_HDR_BYTES + 2)),
        ]
        return out

    def table_part(self, job, regions):
        """Load the function-table regions ``regions`` alone."""
        words = image_words()
        packed = []
        for g in range(D.FTAB_REGIONS):
            if regions >> g & 1:
                packed += words[g * D.FTAB_SEGS:(g + 1) * D.FTAB_SEGS]
        return [self.bytes_in(job, 0, nh_vec.image_bytes(packed), self.table_sp),
                nh_vec.ftab_load(job, regions, self.table_sp, fence=True)]

    async def run_case(self, job, name, desc, want, info_low=None):
        """One failing (or legal) VEC in a job of its own, with the state
        and P buffers copied out after it."""
        rows = self.cfg.max_heads
        await self.clear_faults()
        body = [desc]
        for i, (addr, n) in enumerate(((self.STATE, 8 * rows), (self.SC, 16 * rows),
                                       (self.SA, STRIDE * rows))):
            body.append(self.spad_out(job, 1 + i % 3, addr, n, fence=True)[0])
        rec, state = await self.run_job(job, body)
        self.model.run()
        what = f"job {job:#x} ({name})"
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: the job halted its ring")
        exp = next((r.status for r in self.model.records if r.addr == rec), None)
        self.sb.expect(exp == want, f"{what}: model status {exp}, the test expects {want}")
        self.check_record(rec, job, exp if exp is not None else want)
        self.check_memory(f"memory after {what}")
        got = await self.check_fault_record(f"fault record after {what}")
        if info_low is not None:
            mask, value = info_low
            self.sb.expect(got["valid"] == 1 and got["job"] == job
                           and got["info"] & mask == value,
                           f"{what}: first-error capture {got}, info & {mask:#x} should be "
                           f"{value:#x}")
        self.cases += 1

    async def body(self):
        rng, cfg = self.rng, self.cfg
        rows = cfg.max_heads
        self.cases = 0
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC)) & ~(0x3 << (2 * D.FLT_FTAB))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        job = 0x10
        si = rng.integers(-12000, 12000, (rows, STRIDE // 4))
        low = rng.integers(0, 3000, (rows, STRIDE // 4))
        keep = sorted(rng.choice(cfg.max_tokens, COLS, replace=False).tolist())
        state = np.zeros((rows, 2), dtype="<u4")
        state[:, 0] = f32_bits(0.25)
        state[:, 1] = f32_bits(3.0)
        inputs = [(self.SA, si.astype("<i4").tobytes()), (self.SB, low.astype("<i4").tobytes()),
                  (self.SC, bytes(self.fill_random(16 * rows))), (self.STATE, state.tobytes()),
                  (self.slot_addr(2), D.keep_slot(keep))]
        body = [self.bytes_in(job, i % 4, data, addr) for i, (addr, data) in enumerate(inputs)]
        body.append(D.imp_clear(job, cfg.max_tokens, rows, fence=True))
        rec, st = await self.run_job(job, body)
        self.sb.expect(st != D.RING_ST_HALTED, "the operand job halted its ring")
        self.check_all("memory after the operands")

        def ftab(op, missing):
            return (0xFFFF, missing | (VA.ATT_NAMES[op] << 8))

        # FTAB: nothing loaded since reset.
        job = 0x20
        for op, missing in (("att_p1", EXP2), ("att_p2", EXP2 | RECIP),
                            ("att_imp", EXP2 | RECIP)):
            await self.run_case(job, f"{op}, no region loaded", self.legal(job, op), D.ST_FTAB,
                                ftab(op, missing))
            job += 1
        await self.run_case(job, "att_flag, no region loaded", self.legal(job, "att_flag"),
                            D.ST_OK)
        job += 1
        # EXP2 alone.
        rec, st = await self.run_job(job, self.table_part(job, EXP2))
        self.sb.expect(st != D.RING_ST_HALTED, "the EXP2 load halted its ring")
        job += 1
        for op in ("att_p2", "att_imp"):
            await self.run_case(job, f"{op}, RECIP not loaded", self.legal(job, op), D.ST_FTAB,
                                ftab(op, RECIP))
            job += 1
        await self.run_case(job, "att_p1, EXP2 loaded", self.legal(job, "att_p1"), D.ST_OK)
        job += 1
        rec, st = await self.run_job(job, self.table_part(job, RECIP))
        self.sb.expect(st != D.RING_ST_HALTED, "the RECIP load halted its ring")
        job += 1

        # Descriptor errors, every region loaded.
        for name, desc in self.desc_cases(0):
            w = D.words_of(desc)
            D.set_field(w, 0, D.HDR_JOB, job & 0xFF)
            await self.run_case(job & 0xFF, name, D.raw(w), D.ST_DESC_ERR, (0xFF, D.OP_VEC))
            job += 1

        # The four operations legal after the errors.
        job = 0xF0
        body = [D.imp_clear(job, cfg.max_tokens, rows, fence=True)]
        body += [self.legal(job, op) for op in ("att_p1", "att_flag", "att_p2", "att_imp")]
        body.append(D.imp_store(job, self.img_addr, fence=True))
        img_desc, img_mem = self.image_out(job, 1, fence=True)
        body.append(img_desc)
        await self.clear_faults()
        rec, st = await self.run_job(job, body + [
            self.spad_out(job, 2, self.STATE, 8 * rows, fence=True)[0],
            self.spad_out(job, 3, self.SC, 16 * rows, fence=True)[0]])
        self.model.run()
        exp = next((r.status for r in self.model.records if r.addr == rec), None)
        self.sb.expect(exp == D.ST_OK, f"legal operations: model status {exp}, expected OK")
        self.check_all("memory after the legal operations")
        tok = self.token_table(np.frombuffer(self.mem.read_bytes(img_mem, self.image_bytes),
                                             np.uint8))
        mod = self.token_table(np.frombuffer(self.model.read(img_mem, self.image_bytes),
                                             np.uint8))
        self.sb.expect(np.array_equal(tok, mod), "token table differs from the model")
        self.sb.expect(bool(mod[keep].any()), "the model's token updates are missing")
        self.logger.info(f"{self.cases} cases, {rows} rows of {COLS} positions")
