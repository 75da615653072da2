"""Ring 0 priority at job boundaries (architecture, Commands, ordering and
jobs; command processor unit page, "Ring selection"): ring 1 holds three
jobs; while the first runs (a held command keeps it running long enough
for the next ring 1 job to be prefetched), a job arrives on ring 0. At the
boundary ring 0's job must run next, then the rest of ring 1 (a prefetched
ring 1 job is requeued and fetched again). Then, with both rings idle, ring
1 and ring 0 are doorbelled one cycle apart: ring 0's job runs first. The
expected job order, records and ring registers come from the reference
model stepped at the same job boundaries."""

import pyuvm
from cocotb.triggers import ClockCycles

from cp_base_test import CpBaseTest

CONFIGS = ("smallcell", "macrocell")
SEED_CP_PRIO = 0x9210


@pyuvm.test()
class TestCpRingPriority(CpBaseTest):
    """Ring 0 wins every job boundary; no preemption inside a job."""

    SEED = SEED_CP_PRIO

    def configure(self):
        self.sb.allow_refetch = True
        for e in range(self.p.PORTS):
            self.eng.cfg[e].ready_prob = 0.7
            self.eng.cfg[e].cpl_delay = (2, 20)

    def ring1_job(self, job_id):
        cmds = [self.prog.engine_cmd(job_id, int(e)) for e in self.rng.choice(5, size=3)]
        return self.job(job_id, cmds)

    async def body(self):
        p = self.prog
        held = p.dma(0x71, 0)
        self.eng.cfg[0].hold.add(held[0])
        b1 = self.job(0x71, [held, p.dma(0x71, 1), p.matmul(0x71)])
        b2 = self.ring1_job(0x72)
        b3 = self.ring1_job(0x73)
        await self.submit(1, b1 + b2 + b3, run_model=False)
        self.model.run(max_commands=len(b1))
        await self.wait_for(lambda: self.sb.by_uid[held[0]].accepted is not None, "job 0x71")
        await ClockCycles(self.dut.clk, 80)
        z = self.job(0x70, [p.dma(0x70, 2), p.dma(0x70, 3)])
        await self.submit(0, z)
        await ClockCycles(self.dut.clk, 20)
        self.eng.release(held[0])
        await self.wait_idle()
        # Both rings idle: ring 1 doorbelled one cycle before ring 0.
        c1 = self.job(0x75, [p.dma(0x75, 1)])
        c0 = self.job(0x74, [p.dma(0x74, 2)])
        self.place(1, c1)
        self.place(0, c0)
        await self.doorbell(1, run_model=False)
        await self.doorbell(0)
        await self.wait_idle()

    async def final_checks(self):
        await super().final_checks()
        # The second ring 1 job was prefetched while the first ran, so ring
        # 0's job could only go first through a requeue.
        self.logger.info(f"{self.sb.refetches} read bursts fetched again after a requeue")
        self.sb.expect(self.sb.refetches > 0, "no burst fetched again: no requeue happened")
