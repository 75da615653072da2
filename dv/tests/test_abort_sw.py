"""Software abort during a long job.

A ring-0 job keeps reads and writes in flight on all four channels (short
bursts, long memory latency); a ring-1 job waits behind it. Once writes are
under way, software sets CTRL.abort. Checks: no write lands after the abort
(every AW after the abort point has WSTRB zero or does not exist), every
outstanding burst is answered and drained, the engines return to idle,
ring 0 halts with RING_CONS = RING_PROD, the fault record and IRQ_STATUS
match the model (SW_ABORT, the job's id), no completion record is written,
the ring-1 job then runs, and after RING_CTRL.restart a new ring-0 job
completes normally.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

SEED_ABORT = 0xAB07


@pyuvm.test()
class TestAbortSw(NhBaseTest):
    """CTRL.abort with reads and writes outstanding."""

    SEED = SEED_ABORT
    CYCLE_LIMIT = 200_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(40, 100), wr_lat=(20, 60), r_stall=0.1, w_stall=0.1)

    async def body(self):
        job = 0x11
        body = self.long_body(job, blocks=8, block_bytes=64 * self.cfg.beat_bytes)
        descs, rec = self.builder.job(job, body)
        self.model.abort_job(job, src=D.FLT_SW_ABORT)
        await self.submit(0, descs)
        other_descs, other_rec, _ = self.copy_job(0x12, 4 * self.cfg.beat_bytes, ring=1)
        await self.submit(1, other_descs)
        # Abort once writes are under way and reads are outstanding.
        for _ in range(4000):
            if len(self.mem.wr_log) >= 3 and self.mem.outstanding() > 0:
                break
            await self.cycles(8)
        self.sb.expect(len(self.mem.wr_log) >= 3, "the long job never started writing")
        reads_open = sum(1 for b in self.mem.rd_log if b["last_r"] is None)
        await self.regs.wr(D.REG_CTRL, 0x3)
        abort_cycle = self.cycle
        self.logger.info(f"abort at cycle {abort_cycle}, {reads_open} read bursts open")

        cons, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the abort")
        await self.wait_status_idle()
        await self.wait_ring(1)
        await self.wait_quiet()
        self.model.run()
        self.check_no_write_after(abort_cycle, "software abort")
        self.sb.expect(self.mem.outstanding() == 0, "bursts left without a response")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, "irq_fault not raised by the abort")
        await self.check_fault_record("fault record after the abort")
        await self.check_ring_regs()
        self.check_record(other_rec, 0x12, D.ST_OK)
        self.check_memory("memory after the abort")

        # Restart ring 0 and run a clean job.
        await self.clear_faults()
        await self.restart_ring(0)
        descs, rec3, _ = self.copy_job(0x13, 8 * self.cfg.beat_bytes)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec3, 0x13, D.ST_OK)
        self.check_memory("memory after the restart")
        await self.check_ring_regs()
