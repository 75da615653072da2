"""Deadline expiry aborts a job.

JOB_BEGIN sets a deadline far shorter than the job's DMA traffic. Checks the
DEADLINE fault record against the model, irq_fault, no write landing after
the fault, the engines back to idle and ring 0 halted; then, after restart,
a job with a generous deadline and one without a deadline complete normally.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

SEED_DEADLINE = 0xDEAD


@pyuvm.test()
class TestDeadline(NhBaseTest):
    """JOB_BEGIN deadline expiry during DMA traffic."""

    SEED = SEED_DEADLINE
    CYCLE_LIMIT = 200_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(40, 100), wr_lat=(20, 60), r_stall=0.1)

    async def body(self):
        job = 0x21
        deadline = 3000
        body = self.long_body(job, blocks=8, block_bytes=64 * self.cfg.beat_bytes)
        descs, rec = self.builder.job(job, body, deadline=deadline)
        self.model.abort_job(job, src=D.FLT_DEADLINE)
        await self.submit(0, descs)
        await self.env.irq.wait_level("irq_fault", 1)
        fault_cycle = self.env.irq.rises("irq_fault")[0]
        cons, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the deadline")
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.check_no_write_after(fault_cycle, "deadline expiry")
        first_ar = min(b["ar_cycle"] for b in self.mem.rd_log)
        self.logger.info(f"first AR at cycle {first_ar}, irq_fault at cycle {fault_cycle}")
        self.sb.expect(fault_cycle - first_ar >= deadline - 200,
                       f"irq_fault {fault_cycle - first_ar} cycles after the first AR, "
                       f"before the deadline of {deadline}")
        await self.check_fault_record("fault record after the deadline")
        await self.check_ring_regs()
        self.check_memory("memory after the deadline")

        await self.clear_faults()
        await self.restart_ring(0)
        d1, rec1, _ = self.copy_job(0x22, 8 * self.cfg.beat_bytes, deadline=1_000_000)
        d2, rec2, _ = self.copy_job(0x23, 8 * self.cfg.beat_bytes)
        await self.submit(0, d1 + d2)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec1, 0x22, D.ST_OK)
        self.check_record(rec2, 0x23, D.ST_OK)
        self.check_memory("memory after the restart")
        await self.check_ring_regs()
