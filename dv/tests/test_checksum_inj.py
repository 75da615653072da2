"""Checksum fault injection: a corrupted PE sum is detected and the job aborts.

A first job loads the operands and parameter records of an INT8 MATMUL.
CSUM_INJ is then armed (a random PE row and column, target product in the
first round and accumulator in the second, a random nonzero CSUM_INJ_MASK),
and a second job runs the MATMUL and the DMA of its result. The injection
takes the command's first tile (the first INT8 tile to start after the arm),
so, from the fault table and the register map:

* CHECKSUM (source 12) is the first error, with the job id and info bits
  31:0 the scratchpad byte address of tile 0's first output element, bit 32
  its accumulator bank (0: banks alternate from bank 0 after reset and after
  an abort, and each round follows one); FLT_STATUS bit 12; FLT_COUNT12 up by
  one; irq_fault;
* the job aborts (default severity): ring 0 halted with RING_CONS =
  RING_PROD, no completion record, no AXI write of the result (the result
  DMA depends on the MATMUL), STATUS idle;
* CSUM_INJ.arm reads 0 once the tile has started.

After both rounds and RING_CTRL.restart, a clean MATMUL matches the model
and onnxruntime (the arm is spent, nothing else is corrupted).
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_array_test import NhArrayTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CSUM_INJ = 0xC5A1
CSUM_ARM = 0x1
CSUM_TGT_ACC = 0x2
CSUM_ROW_LSB = 8
CSUM_COL_LSB = 16


@pyuvm.test()
class TestChecksumInj(NhArrayTest):
    """CSUM_INJ on product and accumulator: CHECKSUM names the tile, job aborts."""

    SEED = SEED_CSUM_INJ
    CYCLE_LIMIT = 300_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(2, 16), wr_lat=(2, 16))

    async def body(self):
        job = 0x41
        for target in (0, 1):
            job = await self.injected_run(target, job)
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        p = NhArrayCase.params("matmul", self.rng, self.cfg, m=2 * rows, n=cols, k=32,
                               out_fmt="int8")
        checked = await self.run_array_cases([NhArrayCase("matmul", self.rng, p)],
                                             first_job=job)
        self.logger.info(f"clean job {job:#x}: {checked} INT32 results checked")

    async def injected_run(self, target, job):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        p = NhArrayCase.params("matmul", self.rng, self.cfg, m=2 * rows, n=cols, k=32,
                               out_fmt="int8")
        case = NhArrayCase("matmul", self.rng, p)
        case.place(self.builder, 0, self.cfg.spad_bytes)
        loads = case.descriptors(job)[:len(case.loads)]
        d_load, r_load = self.builder.job(job, loads)
        await self.submit(0, d_load)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(r_load, job, D.ST_OK)

        job += 1
        row = int(self.rng.integers(0, rows))
        col = int(self.rng.integers(0, cols))
        mask = int(self.rng.integers(1, 1 << 32))
        what = (f"{'accumulator' if target else 'product'} of PE ({row}, {col}), mask "
                f"{mask:#010x}, job {job:#x}")
        count0 = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_CHECKSUM)
        await self.regs.wr(D.REG_CSUM_INJ_MASK, mask)
        await self.regs.wr(D.REG_CSUM_INJ, CSUM_ARM | (CSUM_TGT_ACC if target else 0)
                           | row << CSUM_ROW_LSB | col << CSUM_COL_LSB)
        info = case.c_spad  # tile 0, accumulator bank 0
        self.model.abort_job(job, src=D.FLT_CHECKSUM, info=info)
        self.env.irq.clear()
        work = case.descriptors(job)[len(case.loads):]
        d_work, r_work = self.builder.job(job, work)
        submitted = self.cycle
        await self.submit(0, d_work)
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state == D.RING_ST_HALTED, f"{what}: ring 0 state {state}")
        await self.check_ring_regs((0, ))
        got = await self.fault_record()
        self.logger.info(f"{what}: fault record {got}")
        self.sb.compare_fields({k: got[k] for k in ("valid", "src", "job", "info")},
                               {"valid": 1, "src": D.FLT_CHECKSUM, "job": job, "info": info},
                               f"{what}: first-error capture")
        self.sb.expect(got["status"] >> D.FLT_CHECKSUM & 1,
                       f"{what}: FLT_STATUS {got['status']:#x} lacks CHECKSUM")
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_CHECKSUM)
        self.sb.expect(count == count0 + 1, f"{what}: FLT_COUNT12 {count0} -> {count}")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, f"{what}: irq_fault low")
        self.sb.expect(self.mem.read_bytes(r_work, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: a completion record was written")
        landed = [b for b in self.mem.wr_log if b["aw_cycle"] > submitted]
        self.sb.expect(not landed, f"{what}: {len(landed)} AXI write bursts after the job was "
                       f"submitted, first {landed[:1]}")
        arm = await self.regs.rd(D.REG_CSUM_INJ)
        self.sb.expect(arm & CSUM_ARM == 0, f"{what}: CSUM_INJ {arm:#x}: arm still set")
        self.check_memory(f"{what}: memory")
        await self.clear_faults()
        await self.restart_ring(0)
        self.env.irq.clear()
        return job + 1
