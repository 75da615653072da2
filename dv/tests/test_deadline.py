"""Deadline expiry aborts a job.

JOB_BEGIN sets a deadline far shorter than the job's DMA traffic (a job
that completes without the fault fails the test with its record cycle, so
the stimulus is known to outlast the deadline). Checks the
DEADLINE fault record against the model, irq_fault, no write landing after
the fault, the engines back to idle and ring 0 halted; then, after restart,
a job with a generous deadline and one without a deadline complete normally.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_DEADLINE = 0xDEAD


@pyuvm.test()
class TestDeadline(NhBaseTest):
    """JOB_BEGIN deadline expiry during DMA traffic."""

    SEED = SEED_DEADLINE
    CYCLE_LIMIT = 200_000
    RING_SIZES = (64, 16)

    def mem_config(self):
        # Slow memory: the job's traffic takes several times its deadline
        # (the fetch of JOB_BEGIN to the last record beat of 16 blocks).
        return NhMemConfig(rd_lat=(100, 200), wr_lat=(40, 80), r_stall=0.2)

    async def body(self):
        job = 0x21
        deadline = 2000
        dsts = []
        body = self.long_body(job, blocks=16, block_bytes=64 * self.cfg.beat_bytes, dsts=dsts)
        descs, rec = self.builder.job(job, body, deadline=deadline)
        dsts.append((rec, rec + D.REC_BYTES))
        self.model.abort_job(job, src=D.FLT_DEADLINE)
        await self.submit(0, descs)
        # Wait for the fault; a job that ends first means the stimulus did not
        # outlast the deadline, which says nothing about the design.
        self.env.watchdog.waiting_for = "irq_fault after the deadline"
        while self.env.irq.level["irq_fault"] == 0:
            if self.record_write(rec) is not None:
                first_ar = min(b["ar_cycle"] for b in self.mem.rd_log)
                self.sb.expect(False, f"the job wrote its record at cycle "
                               f"{self.record_write_cycle(rec)} (first AR at {first_ar}) "
                               f"without a DEADLINE fault, deadline {deadline}")
                return
            await self.cycles(16)
        fault_cycle = self.env.irq.rises("irq_fault")[0]
        cons, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the deadline")
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.check_no_write_after(fault_cycle, "deadline expiry", dsts)
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       "the aborted job wrote its completion record")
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
