"""A double-bit error in a per-channel parameter record: the vector unit's
POISON at log and at abort severity.

A MATMUL over two column blocks loads its parameter records with the ECC
injection armed (word mode, two bits) on the first word of the record of
column ``ARRAY_COLS`` (the first column of block 1), so that the vector
unit's record load for the tiles of block 1 reads a poisoned word. SPAD_DBE
is set to log and masked, so that the vector unit's POISON decides what
happens (vector unit page, "Poison"; fault table):

* POISON at log: the MATMUL completes with status POISON and the job runs
  on: its record has status POISON, the ring keeps running;
* POISON at abort (default): the job aborts: ring 0 halted with RING_CONS =
  RING_PROD, no completion record, no AXI write after the job was submitted
  (the result DMA waits for the MATMUL), STATUS idle; after RING_CTRL.restart
  a clean MATMUL matches the model and onnxruntime.

Both rounds: FLT_STATUS holds SPAD_DBE and POISON and nothing else,
FLT_COUNT10 rises, irq_fault rises (POISON unmasked), and the first-error
capture is the scratchpad's SPAD_DBE (client VEC, the word, the job) or the
vector unit's POISON (the job, the word's byte address). The first round's
result is not compared (which tiles are stored around a poisoned tile is
not fixed by the specification); the model's memory image takes the bytes
the design wrote there.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_array_test import NhArrayTest
from env.nh_base_test import with_sev
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_VEC_POISON = 0x7EC9
INFO_CLIENT_LSB = 37
SEV_LOG = 0
SEV_ABORT = 1


@pyuvm.test()
class TestVecPoison(NhArrayTest):
    """Poisoned parameter record: vector-unit POISON at log and at abort."""

    SEED = SEED_VEC_POISON
    CYCLE_LIMIT = 300_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(2, 16), wr_lat=(2, 16))

    async def body(self):
        await self.reg_wr(D.REG_FLT_MASK, 0xFFFFFFFF & ~(1 << D.FLT_SPAD_DBE))
        job = 0x51
        for sev in (SEV_LOG, SEV_ABORT):
            sev0 = with_sev(with_sev(D.SEV0_RESET, D.FLT_SPAD_DBE, SEV_LOG), D.FLT_POISON, sev)
            await self.reg_wr(D.REG_FLT_SEV0, sev0)
            job = await self.poisoned_run(sev, job)
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.reg_wr(D.REG_FLT_MASK, 0xFFFFFFFF)
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        p = NhArrayCase.params("matmul", self.rng, self.cfg, m=2 * rows, n=2 * cols, k=16,
                               out_fmt="int8")
        checked = await self.run_array_cases([NhArrayCase("matmul", self.rng, p)],
                                             first_job=job)
        self.logger.info(f"clean job {job:#x}: {checked} INT32 results checked")

    async def poisoned_run(self, sev, job):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        p = NhArrayCase.params("matmul", self.rng, self.cfg, m=2 * rows, n=2 * cols, k=16,
                               out_fmt="int8")
        case = NhArrayCase("matmul", self.rng, p)
        case.place(self.builder, 0, self.cfg.spad_bytes)
        word = (case.p_spad + 16 * cols) >> 3
        bit0 = int(self.rng.integers(0, 72))
        bit1 = int((bit0 + self.rng.integers(1, 72)) % 72)
        what = f"POISON at {'log' if sev == SEV_LOG else 'abort'} (word {word:#x})"
        loads = case.descriptors(job)[:len(case.loads)]
        await self.regs.wr(D.REG_INJ_ADDR, word)
        await self.regs.wr(D.REG_INJ_CTRL, 0x1 | 0x4 | bit0 << 8 | bit1 << 16)
        d_load, r_load = self.builder.job(job, loads)
        await self.submit(0, d_load)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(r_load, job, D.ST_OK)
        inj = await self.regs.rd(D.REG_INJ_CTRL)
        self.sb.expect(inj & 1 == 0, f"{what}: INJ_CTRL.arm still set after the load")

        job += 1
        count0 = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_POISON)
        work = case.descriptors(job)[len(case.loads):]
        d_work, r_work = self.builder.job(job, work)
        if sev != SEV_LOG:
            self.model.abort_job(job, src=D.FLT_POISON, info=word << 3)
        self.env.irq.clear()
        submitted = self.cycle
        await self.submit(0, d_work)
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        got = await self.fault_record()
        self.logger.info(f"{what}: fault record {got}")
        need = 1 << D.FLT_SPAD_DBE | 1 << D.FLT_POISON
        self.sb.expect(got["status"] == need, f"{what}: FLT_STATUS {got['status']:#x}, "
                       f"expected {need:#x}")
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_POISON)
        self.sb.expect(count > count0, f"{what}: FLT_COUNT10 {count0} -> {count}")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, f"{what}: irq_fault low")
        fields = {k: got[k] for k in ("valid", "src", "job", "info")}
        dbe = {"valid": 1, "src": D.FLT_SPAD_DBE, "job": job,
               "info": (D.SC_VEC << INFO_CLIENT_LSB) | word}
        poison = {"valid": 1, "src": D.FLT_POISON, "job": job, "info": word << 3}
        self.sb.expect(fields in (dbe, poison),
                       f"{what}: capture {fields}, expected {dbe} or {poison}")
        if sev == SEV_LOG:
            self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted")
            self.check_record(r_work, job, D.ST_POISON)
            out_len = case.m_rows * case.out_width()
            self.model.write(case.c_mem, self.mem.read_bytes(case.c_mem, out_len))
            self.model.write(r_work, self.mem.read_bytes(r_work, D.REC_BYTES))
            self.check_memory(f"{what}: memory outside the result")
        else:
            self.sb.expect(state == D.RING_ST_HALTED, f"{what}: ring 0 state {state}")
            await self.check_ring_regs((0, ))
            self.sb.expect(self.mem.read_bytes(r_work, D.REC_BYTES) == bytes(D.REC_BYTES),
                           f"{what}: a completion record was written")
            landed = [b for b in self.mem.wr_log if b["aw_cycle"] > submitted]
            self.sb.expect(not landed, f"{what}: {len(landed)} AXI write bursts after the job "
                           f"was submitted, first {landed[:1]}")
            self.check_memory(f"{what}: memory")
            await self.restart_ring(0)
        await self.clear_faults()
        self.env.irq.clear()
        return job + 1
