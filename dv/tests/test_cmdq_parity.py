"""Command-queue parity injection.

CMDQ_INJ arms a single-bit flip in a queue entry. The next job must fail
with a CMDQ_PARITY fault (severity abort by default): the entry is not
issued, the job writes no completion record, ring 0 halts, and the fault
status and first-error capture match the model. After a restart a clean
job completes normally, so the parity error left nothing behind.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CMDQ = 0xC0DE


@pyuvm.test()
class TestCmdqParity(NhBaseTest):
    """An injected queue parity error aborts the job."""

    SEED = SEED_CMDQ
    CYCLE_LIMIT = 100_000

    async def body(self):
        for n, (word, bit) in enumerate(((0, 3), (5, 17))):
            job = 0x31 + 2 * n
            await self.regs.wr(D.REG_CMDQ_INJ, 0x1 | (bit << 8) | (word << 16))
            descs, rec, _ = self.copy_job(job, 4 * self.cfg.beat_bytes)
            self.model.abort_job(job, src=D.FLT_CMDQ_PARITY)
            await self.submit(0, descs)
            cons, state = await self.wait_ring(0)
            self.sb.expect(state == D.RING_ST_HALTED,
                           f"ring 0 state {state} after the parity error")
            await self.wait_status_idle()
            await self.wait_quiet()
            self.model.run()
            flt = await self.regs.rd(D.REG_FLT_STATUS)
            self.sb.expect(flt >> D.FLT_CMDQ_PARITY & 1, f"FLT_STATUS {flt:#x} lacks CMDQ_PARITY")
            got = await self.fault_record()
            exp = self.model_fault_record(with_info=False)
            self.sb.compare_fields(got, {"valid": 1, "src": exp["src"], "status": exp["status"]},
                                   f"fault record after parity injection {n}")
            self.sb.expect(self.env.irq.level["irq_fault"] == 1, "irq_fault not raised")
            await self.check_ring_regs()
            self.check_memory(f"memory after parity injection {n}")
            # A clean job after the restart.
            await self.clear_faults()
            await self.restart_ring(0)
            descs, rec2, _ = self.copy_job(job + 1, 4 * self.cfg.beat_bytes)
            await self.submit(0, descs)
            await self.wait_ring(0)
            await self.wait_quiet()
            self.model.run()
            self.check_record(rec2, job + 1, D.ST_OK)
            self.check_memory(f"memory after restart {n}")
            await self.check_ring_regs()
