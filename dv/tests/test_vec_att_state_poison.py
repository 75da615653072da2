"""A double-bit ECC error in the state buffer of ATT_P1 and ATT_P2 and in the
keep list of ATT_IMP with ATT_KLIST (the vector unit's attention
sub-operations), against the model and the specification (the vector unit
page, "Attention VEC operations", Poison: a poisoned state word, A, B or
keep-list word stops the walks, no vector is admitted after it, the vectors
in flight finish and their items are written, then the completion carries
POISON with the first poisoned word's byte address; the attention
sequencer page, "VEC sub-operations": the state ``(m, l)`` of row ``r`` at
``P + 8r``, read before the walks).

SPAD_DBE is set to log and masked and POISON to log, so that the vector
unit's POISON decides the status and every job runs on. One job loads the
exp and recip regions of the function table. Then, per case, the ECC
injection (INJ_CTRL word mode, two bits) is armed on one word before the
job that brings the operands in writes it, and the job runs one operation
over MAX_HEADS rows whose outputs hold known bytes:

* ATT_P1 from the stored state (no ATT_INIT), the ``m`` word of row 2
  poisoned: the state words are read before any vector, so no state is
  written (every row keeps its bytes);
* ATT_P2 from the stored state, the ``(m, l)`` word of row 1 poisoned: no
  P byte is written;
* ATT_IMP with ATT_KLIST after an IMP_CLEAR, the keep-list word of
  positions 40 to 43 (the second group of eight vectors in the smallcell)
  poisoned: the token scores of the groups after the poisoned word's
  group stay zero (no vector of them is admitted), every other token score
  is the model's or zero (the image copied out after the command).

Checks per case: the record's status is POISON; FLT_STATUS holds SPAD_DBE
and POISON and nothing else; the POISON count rises; the first-error
capture is the scratchpad's SPAD_DBE (client VEC, the word) or the vector
unit's POISON (the job, the word's byte address); the outputs as listed;
STATUS goes idle.

ATT_P1's output is the state region itself, which holds the poisoned word:
its DMA copy to memory sends each beat that takes a byte of that word with
WSTRB zero (DMA page, "Write path", Poison), so memory keeps its own bytes
in those beats (the neighbouring rows' bytes in them included) and every
other byte of the copy is the state the job brought in. Two more copies
take the state rows before and after the poisoned row, which read no
poisoned word, so every other row is checked whole. A state written after
the poison shows in those copies, and a rewritten poisoned row (a clean
word) would be copied with its bytes written.

The model follows the ATT_P1 and ATT_P2 cases (its injection is armed with
the design's): the poisoned state word, the operation's POISON with
nothing written, and the DMA copies with their WSTRB-zero beats; the memory
image must match it. Where ATT_IMP's walks stop at a poisoned keep-list
word is a matter of timing: the model does not follow that injection, and
after the checks its memory image takes the bytes the design wrote. Last,
the same three operations on clean operands match the model bit for bit
(state, P buffer, token table).
"""

import numpy as np
import pyuvm

from env.nh_att_ext_test import NhAttExtTest, f32_bits
from env.nh_base_test import with_sev
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D
from model import nh_vec_att as VA

CONFIGS = ("smallcell",)
SEED_VEC_ATT_STATE_POISON = 0x7EAD
INFO_CLIENT_LSB = 37
SEV_LOG = 0
COLS = 80
STRIDE = 4 * COLS
P_STRIDE = 80
KL_POS = 40  # first position of the poisoned keep-list word


@pyuvm.test()
class TestVecAttStatePoison(NhAttExtTest):
    """Poisoned state word (ATT_P1, ATT_P2) and keep-list word (ATT_IMP)."""

    SEED = SEED_VEC_ATT_STATE_POISON
    CYCLE_LIMIT = 500_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(2, 16), wr_lat=(2, 16))

    def scale(self):
        return f32_bits(1.0 / 2500.0)

    def state_bytes(self, si):
        rows = si.shape[0]
        st = np.zeros((rows, 2), dtype="<u4")
        for r in range(rows):
            st[r, 0] = f32_bits(float(si[r, :COLS].max()) / 2500.0)
            st[r, 1] = f32_bits(1.0 + float(self.rng.random()) * 4)
        return st.tobytes()

    def klist(self):
        return self.slot_addr(2) + D.KL_HDR_BYTES

    def job_body(self, job, op, spare_row=None):
        """(body, (spad, bytes, memory address) of the output copy, old
        output bytes, keep list, [(spad, bytes, memory address)] of the
        extra state copies). With ``spare_row`` (ATT_P1), two more copies
        take the state rows before and after that row, so that they read
        no word of it."""
        cfg = self.cfg
        rows = cfg.max_heads
        si = self.rng.integers(-12000, 12000, (rows, COLS)).astype("<i4")
        keep = sorted(self.rng.choice(cfg.max_tokens, COLS, replace=False).tolist())
        state = self.state_bytes(si)
        inputs = [(self.SA, si.tobytes())]
        kw = dict(a=self.SA, a_stride=STRIDE, p=self.STATE, scale=self.scale(),
                  row_mask=0xFFFF, fence=True)
        if op == "att_p1":
            old = state
            inputs.append((self.STATE, state))
            cmd = VA.att_vec(job, op, rows, COLS, **kw)
            out = (self.STATE, 8 * rows)
        elif op == "att_p2":
            old = bytes(self.fill_random(P_STRIDE * rows))
            inputs += [(self.STATE, state), (self.SC, old)]
            cmd = VA.att_vec(job, op, rows, COLS, c=self.SC, c_stride=P_STRIDE, **kw)
            out = (self.SC, P_STRIDE * rows)
        else:
            old = None
            inputs += [(self.STATE, state), (self.slot_addr(2), D.keep_slot(keep))]
            cmd = VA.att_vec(job, op, rows, COLS, b=self.klist(), klist=True, **kw)
            out = None
        body = [self.bytes_in(job, i % 4, data, a) for i, (a, data) in enumerate(inputs)]
        if op == "att_imp":
            body.append(D.imp_clear(job, cfg.max_tokens, rows))
        body += [D.fence(job), cmd]
        if out is not None:
            desc, mem = self.spad_out(job, 1, out[0], out[1], fence=True)
            outs = (out[0], out[1], mem)
        else:
            body.append(D.imp_store(job, self.img_addr, fence=True))
            desc, mem = self.image_out(job, 1, fence=True)
            outs = (self.img_addr, self.image_bytes, mem)
        body.append(desc)
        extra = []
        if spare_row is not None:
            for lo, hi in ((0, spare_row), (spare_row + 1, rows)):
                if hi > lo:
                    desc, mem = self.spad_out(job, 2, self.STATE + 8 * lo, 8 * (hi - lo),
                                              fence=True)
                    body.append(desc)
                    extra.append((self.STATE + 8 * lo, 8 * (hi - lo), mem))
        return body, outs, old, keep, extra

    async def poisoned(self, job, op, byte, what):
        rows = self.cfg.max_heads
        await self.clear_faults()
        self.env.irq.clear()
        count0 = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_POISON)
        word = byte >> 3
        bit0 = int(self.rng.integers(0, 72))
        bit1 = int((bit0 + self.rng.integers(1, 72)) % 72)
        # The model follows a poisoned state word of ATT_P1 and ATT_P2 (and
        # the DMA copies of the state); where ATT_IMP's walks stop at a
        # poisoned keep-list word is a matter of timing, so that case's
        # injection is the design's alone.
        follows = op != "att_imp"
        inj_wr = self.reg_wr if follows else self.regs.wr
        await inj_wr(D.REG_INJ_ADDR, word)
        await inj_wr(D.REG_INJ_CTRL, 0x1 | 0x4 | bit0 << 8 | bit1 << 16)
        spare = (byte - self.STATE) // 8 if op == "att_p1" else None
        body, (spad, nbytes, mem), old, keep, extra = self.job_body(job, op, spare)
        before = np.frombuffer(self.mem.read_bytes(mem, nbytes), np.uint8).copy()
        self.engines.clear()
        rec, state = await self.run_job(job, body)
        await self.wait_status_idle()
        self.model.run()
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted (POISON at log)")
        if state == D.RING_ST_HALTED:
            await self.restart_ring(0)
        inj = await self.regs.rd(D.REG_INJ_CTRL)
        self.sb.expect(inj & 1 == 0, f"{what}: INJ_CTRL.arm still set after the job")
        self.check_record(rec, job, D.ST_POISON)
        vec = [s for s in self.engines.spans(D.ENG_VECTOR) if s[2] == D.OP_VEC]
        self.sb.expect(len(vec) == 1 and vec[0][3] == D.ST_POISON,
                       f"{what}: VECTOR completions {vec}, expected one with POISON")
        got = await self.fault_record()
        need = 1 << D.FLT_SPAD_DBE | 1 << D.FLT_POISON
        self.sb.expect(got["status"] == need, f"{what}: FLT_STATUS {got['status']:#x}, "
                       f"expected {need:#x}")
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_POISON)
        self.sb.expect(count > count0, f"{what}: POISON count {count0} -> {count}")
        fields = {k: got[k] for k in ("valid", "src", "job", "info")}
        dbe = {"valid": 1, "src": D.FLT_SPAD_DBE, "job": job,
               "info": (D.SC_VEC << INFO_CLIENT_LSB) | word}
        poison = {"valid": 1, "src": D.FLT_POISON, "job": job, "info": word << 3}
        self.sb.expect(fields in (dbe, poison),
                       f"{what}: capture {fields}, expected {dbe} or {poison}")
        self.logger.info(f"{what}: capture {fields}")
        dut = np.frombuffer(self.mem.read_bytes(mem, nbytes), np.uint8)
        if op == "att_p1":
            # The state region holds the poisoned word: the copy's beats that
            # take a byte of it go with WSTRB zero (DMA page, "Write path"),
            # so memory keeps its bytes there; every other byte is the state
            # as the job brought it in, since ATT_P1 wrote no state.
            beat = self.cfg.beat_bytes
            lo = mem + (byte - self.STATE)
            first, last = lo // beat * beat, (lo + 7) // beat * beat + beat
            addr = mem + np.arange(nbytes)
            held = (addr >= first) & (addr < last)
            want = np.where(held, before, np.frombuffer(old, np.uint8))
            diff = sorted({int(i) // 8 for i in np.nonzero(dut != want)[0]})
            self.sb.expect(not diff, f"{what}: state copy differs in rows {diff} (bytes of the "
                           "beats that take the poisoned word keep memory's bytes, the others "
                           "the state brought in)")
            for sp, n, m in extra:
                got = np.frombuffer(self.mem.read_bytes(m, n), np.uint8)
                off = sp - self.STATE
                rows_bad = [off // 8 + r for r in range(n // 8)
                            if not np.array_equal(got[8 * r:8 * r + 8],
                                                  np.frombuffer(old, np.uint8)[
                                                      off + 8 * r:off + 8 * r + 8])]
                self.sb.expect(not rows_bad,
                               f"{what}: state rows {rows_bad} written although the state "
                               "words are read before any vector is admitted")
        elif op == "att_p2":
            prev = np.frombuffer(old, np.uint8)
            stride = nbytes // rows
            changed = [r for r in range(rows)
                       if not np.array_equal(dut[r * stride:(r + 1) * stride],
                                             prev[r * stride:(r + 1) * stride])]
            self.sb.expect(not changed,
                           f"{what}: rows {changed} written although the state words are read "
                           "before any vector is admitted")
        else:
            tok = self.token_table(dut)
            mod = self.token_table(np.frombuffer(self.model.read(mem, nbytes), np.uint8))
            group = 8 * self.cfg.vec_lanes
            late = keep[(KL_POS // group + 1) * group:]
            self.sb.expect(not tok[late].any(),
                           f"{what}: token scores of the groups after the poisoned word "
                           f"updated ({int((tok[late] != 0).sum())} tokens)")
            ok = bool(np.all((tok == mod) | (tok == 0)))
            self.sb.expect(ok, f"{what}: a token score is neither the model's nor zero")
            self.sb.expect(bool(mod[keep].any()), f"{what}: the model's updates are missing")
        if follows:
            exp = next((x.status for x in self.model.records if x.addr == rec), None)
            self.sb.expect(exp == D.ST_POISON, f"{what}: model status {exp}, expected POISON")
        else:
            # The model does not follow this poison: it takes the design's
            # bytes from here on.
            self.model.write(mem, self.mem.read_bytes(mem, nbytes))
            self.model.write(rec, self.mem.read_bytes(rec, D.REC_BYTES))
            self.model.spad_write(spad, self.mem.read_bytes(mem, nbytes))
        self.check_memory(f"{what}: memory")
        await self.clear_faults()
        self.env.irq.clear()

    async def body(self):
        cfg = self.cfg
        await self.reg_wr(D.REG_FLT_MASK, 0xFFFFFFFF & ~(1 << D.FLT_SPAD_DBE))
        sev0 = with_sev(with_sev(D.SEV0_RESET, D.FLT_SPAD_DBE, SEV_LOG), D.FLT_POISON, SEV_LOG)
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        job = 0x51
        rec, state = await self.run_job(job, self.table_descs(job))
        self.sb.expect(state != D.RING_ST_HALTED, "the table load halted ring 0")
        self.check_all("memory after the table load")
        rows = cfg.max_heads
        r1, r2 = min(1, rows - 1), min(2, rows - 1)
        await self.poisoned(0x52, "att_p1", self.STATE + 8 * r2,
                            f"ATT_P1: poisoned state word of row {r2}")
        await self.poisoned(0x53, "att_p2", self.STATE + 8 * r1,
                            f"ATT_P2: poisoned state word of row {r1}")
        await self.poisoned(0x54, "att_imp", self.klist() + 2 * KL_POS,
                            f"ATT_IMP: poisoned keep-list word of positions {KL_POS}.."
                            f"{KL_POS + 3}")
        for job, op in ((0x55, "att_p1"), (0x56, "att_p2"), (0x57, "att_imp")):
            body, _, _, keep, _ = self.job_body(job, op)
            rec, state = await self.run_job(job, body)
            self.model.run()
            self.sb.expect(state != D.RING_ST_HALTED, f"clean {op}: ring 0 halted")
            if state == D.RING_ST_HALTED:
                await self.restart_ring(0)
            exp = next((x.status for x in self.model.records if x.addr == rec), None)
            self.sb.expect(exp == D.ST_OK, f"clean {op}: model status {exp}, expected OK")
            self.check_record(rec, job, D.ST_OK)
            self.check_memory(f"memory after the clean {op}")
