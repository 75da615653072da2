"""A double-bit ECC error in a score word read by ATT_P2 and by ATT_P1 (the
vector unit's attention sub-operations), against the model and the vector
unit page, "Poison" of the VEC stream engine.

SPAD_DBE is set to log and masked and POISON to log, so that the vector
unit's POISON decides the status and every job runs on. One job loads the
exp and recip regions of the function table. Then, per case, the ECC
injection (INJ_CTRL word mode, two bits) is armed on one score word of row
``r`` before the job that brings the scores in writes it, and the job runs
one ATT operation over MAX_HEADS rows (a P buffer or state buffer filled
with known bytes before), then copies the output buffer to memory:

* ATT_P2 from a stored state, the poisoned word in row 2;
* ATT_P1 with ATT_INIT over two numeric chunks, the poisoned word in row 1,
  second chunk.

Checks: the record's status is POISON; FLT_STATUS holds SPAD_DBE and
POISON and nothing else; the POISON count rises; the first-error capture is
the scratchpad's SPAD_DBE (client VEC, the word) or the vector unit's
POISON (the job, the word's byte address); the output rows before ``r`` are
the model's (written), the rows after ``r`` keep the bytes written before
(nothing after the poisoned item is written), and of row ``r`` ATT_P1
writes nothing (its state is written once, after the row's last chunk)
while ATT_P2's bytes are each the model's or the old one. The model does
not model poison: after these checks the memory image takes the bytes the
design wrote. Last, the same ATT_P2 and ATT_P1 on clean scores match the
model bit for bit.
"""

import numpy as np
import pyuvm

from env.nh_att_ext_test import NhAttExtTest, f32_bits
from env.nh_base_test import with_sev
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D
from model import nh_vec_att as VA

CONFIGS = ("smallcell",)
SEED_VEC_ATT_POISON = 0x7EA9
INFO_CLIENT_LSB = 37
SEV_LOG = 0
STRIDE = 64  # bytes between score rows: 16 positions
COLS = 14
P_STRIDE = 16


@pyuvm.test()
class TestVecAttPoison(NhAttExtTest):
    """Poisoned score word in ATT_P2 and ATT_P1: POISON, nothing written after."""

    SEED = SEED_VEC_ATT_POISON
    CYCLE_LIMIT = 400_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(2, 16), wr_lat=(2, 16))

    def scale(self):
        return f32_bits(1.0 / 2500.0)

    def state_bytes(self, si):
        """A state (m, l) per row for ATT_P2: m near the row's largest score,
        l positive (any finite state is legal)."""
        rows = si.shape[0]
        st = np.zeros((rows, 2), dtype="<u4")
        for r in range(rows):
            st[r, 0] = f32_bits(float(si[r].max()) / 2500.0)
            st[r, 1] = f32_bits(1.0 + float(self.rng.random()) * 4)
        return st.tobytes()

    def descriptor(self, job, op):
        rows = self.cfg.max_heads
        if op == "att_p2":
            return VA.att_vec(job, op, rows, COLS, a=self.SA, a_stride=STRIDE, p=self.STATE,
                              scale=self.scale(), row_mask=0xFFFF, c=self.SC,
                              c_stride=P_STRIDE, fence=True)
        return VA.att_vec(job, op, rows, COLS, a=self.SA, a_stride=STRIDE, p=self.STATE,
                          scale=self.scale(), row_mask=0xFFFF, init=True, fence=True)

    def out_region(self, op):
        """(address, bytes per row, row stride) of the operation's output."""
        if op == "att_p2":
            return self.SC, COLS, P_STRIDE
        return self.STATE, 8, 8

    def job_body(self, job, op, si):
        rows = self.cfg.max_heads
        addr, _, stride = self.out_region(op)
        old = bytes(self.fill_random(rows * stride))
        inputs = [(self.SA, si.astype("<i4").tobytes())]
        if op == "att_p2":
            inputs += [(self.STATE, self.state_bytes(si)), (self.SC, old)]
        else:
            inputs.append((self.STATE, old))
        body = [self.bytes_in(job, i % 4, data, a) for i, (a, data) in enumerate(inputs)]
        body += [D.fence(job), self.descriptor(job, op)]
        out, mem = self.spad_out(job, 1, addr, rows * stride, fence=True)
        body.append(out)
        return body, old, mem

    async def poisoned(self, job, op, row, pos):
        rows = self.cfg.max_heads
        si = self.rng.integers(-12000, 12000, (rows, STRIDE // 4))
        byte = self.SA + row * STRIDE + 4 * pos
        word = byte >> 3
        bit0 = int(self.rng.integers(0, 72))
        bit1 = int((bit0 + self.rng.integers(1, 72)) % 72)
        what = f"{op}: poisoned score word {word:#x} (row {row}, position {pos})"
        await self.clear_faults()
        self.env.irq.clear()
        count0 = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_POISON)
        await self.regs.wr(D.REG_INJ_ADDR, word)
        await self.regs.wr(D.REG_INJ_CTRL, 0x1 | 0x4 | bit0 << 8 | bit1 << 16)
        body, old, mem = self.job_body(job, op, si)
        rec, state = await self.run_job(job, body)
        self.model.run()
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted (POISON at log)")
        inj = await self.regs.rd(D.REG_INJ_CTRL)
        self.sb.expect(inj & 1 == 0, f"{what}: INJ_CTRL.arm still set after the job")
        self.check_record(rec, job, D.ST_POISON)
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
        # Rows before the poisoned one as the model writes them; the rest as
        # it was (ATT_P2's poisoned row: each byte the model's or the old).
        addr, width, stride = self.out_region(op)
        dut = np.frombuffer(self.mem.read_bytes(mem, rows * stride), np.uint8)
        mod = np.frombuffer(self.model.read(mem, rows * stride), np.uint8)
        prev = np.frombuffer(old, np.uint8)
        for r in range(rows):
            sl = slice(r * stride, r * stride + width)
            if r < row:
                ok = np.array_equal(dut[sl], mod[sl])
                self.sb.expect(ok, f"{what}: row {r} (before the poisoned row) is not the "
                               "model's")
            elif r > row or op == "att_p1":
                ok = np.array_equal(dut[sl], prev[sl])
                self.sb.expect(ok, f"{what}: row {r} written after the poisoned item")
            else:
                ok = bool(np.all((dut[sl] == mod[sl]) | (dut[sl] == prev[sl])))
                self.sb.expect(ok, f"{what}: a byte of the poisoned row is neither the "
                               "model's nor the old one")
        for r in range(rows):
            sl = slice(r * stride + width, (r + 1) * stride)
            self.sb.expect(np.array_equal(dut[sl], prev[sl]),
                           f"{what}: bytes of row {r} past COLS written")
        self.logger.info(f"{what}: capture {fields}")
        # The model has no poison: it takes the design's bytes from here on.
        self.model.write(mem, self.mem.read_bytes(mem, rows * stride))
        self.model.write(rec, self.mem.read_bytes(rec, D.REC_BYTES))
        self.model.spad_write(addr, self.mem.read_bytes(mem, rows * stride))
        self.check_memory(f"{what}: memory")
        await self.clear_faults()
        self.env.irq.clear()
        if state == D.RING_ST_HALTED:
            # Already a failure: restart so that the next case runs.
            await self.restart_ring(0)

    async def body(self):
        await self.reg_wr(D.REG_FLT_MASK, 0xFFFFFFFF & ~(1 << D.FLT_SPAD_DBE))
        sev0 = with_sev(with_sev(D.SEV0_RESET, D.FLT_SPAD_DBE, SEV_LOG), D.FLT_POISON, SEV_LOG)
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        job = 0x51
        rec, state = await self.run_job(job, self.table_descs(job))
        self.sb.expect(state != D.RING_ST_HALTED, "the table load halted ring 0")
        self.check_all("memory after the table load")
        rows = self.cfg.max_heads
        r = self.cfg.array_rows  # numeric chunk of ATT_P1
        await self.poisoned(0x52, "att_p2", min(2, rows - 1), 5)
        await self.poisoned(0x53, "att_p1", min(1, rows - 1), r + 1)
        # Clean scores: both operations match the model (the severities stay:
        # a poisoned word left in the scratchpad is overwritten by the first
        # clean job's load).
        for job, op in ((0x54, "att_p2"), (0x55, "att_p1")):
            si = self.rng.integers(-12000, 12000, (rows, STRIDE // 4))
            body, _, _ = self.job_body(job, op, si)
            rec, state = await self.run_job(job, body)
            self.model.run()
            self.sb.expect(state != D.RING_ST_HALTED, f"clean {op}: ring 0 halted")
            if state == D.RING_ST_HALTED:
                await self.restart_ring(0)
            exp = next((x.status for x in self.model.records if x.addr == rec), None)
            self.sb.expect(exp == D.ST_OK, f"clean {op}: model status {exp}, expected OK")
            # This job's record only: the model has OK for the poisoned jobs
            # (it took their records' bytes from the design).
            self.check_record(rec, job, D.ST_OK)
            self.check_memory(f"memory after the clean {op}")
