"""Job deadline (Descriptors, jobs and numerics, JOB_BEGIN; command processor
unit page, "Deadline"): a job whose deadline is longer than its run
completes with its record; a job with a deadline of 300 cycles and a
command that never completes raises DEADLINE (running job's id, info 0)
300 cycles after its JOB_BEGIN issued, is aborted (engines drained, no
record) and halts its ring; after the restart a job without a deadline
runs far longer than 300 cycles and completes. Records, events and ring
registers against the reference model; the expiry time against the
observed fetch of the JOB_BEGIN and the first command's offer."""

import pyuvm
from cocotb.triggers import ClockCycles

from cp_base_test import CpBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CP_DEADLINE = 0xDEAD
DEADLINE = 300


@pyuvm.test()
class TestCpDeadline(CpBaseTest):
    """Deadline expiry aborts; a met deadline and no deadline do not."""

    SEED = SEED_CP_DEADLINE

    def configure(self):
        self.sb.allow_refetch = True
        for e in range(self.p.PORTS):
            self.eng.cfg[e].ready_prob = 0.8
            self.eng.cfg[e].cpl_delay = (5, 40)

    async def body(self):
        p = self.prog
        await self.submit(0, self.job(0xE1, [p.dma(0xE1, 0), p.matmul(0xE1)], deadline=3000))
        await self.wait_idle()
        held = p.dma(0xE2, 1)
        self.eng.cfg[1].hold.add(held[0])
        self.model.abort_job(0xE2)
        cmds = await self.submit(0, self.job(0xE2, [p.dma(0xE2, 0), held, p.matmul(0xE2)],
                                             deadline=DEADLINE))
        await self.wait_for(lambda: self.env.faults.of_src(D.FLT_DEADLINE), "DEADLINE",
                            limit=DEADLINE + 400)
        self.aborted(0xE2)
        ev = self.env.faults.of_src(D.FLT_DEADLINE)
        if ev:
            cycle = ev[0][0]
            first = min(c.offered for c in cmds if c.on_engine and c.offered is not None)
            jb = cmds[0]
            fetched = max(r["last_cycle"] for r in self.env.mem.reads
                          if r["addr"] <= jb.addr < r["addr"] + r["beats"] * self.p.beat
                          and r["last_cycle"] is not None and r["last_cycle"] < cycle)
            self.logger.info(f"DEADLINE {cycle - first} cycles after the first command's offer, "
                             f"{cycle - fetched} after the JOB_BEGIN's fetch")
            self.sb.expect(cycle - fetched > DEADLINE,
                           f"DEADLINE {cycle - fetched} cycles after the JOB_BEGIN was fetched")
            self.sb.expect(cycle - first <= DEADLINE + 8,
                           f"DEADLINE {cycle - first} cycles after the first command's offer")
        await self.wait_idle()
        self.sb.expect(self.regs.state[0] == D.RING_ST_HALTED, "ring 0 not halted")
        await self.regs.restart(0)
        self.model.restart(0)
        await ClockCycles(self.dut.clk, 4)
        self.eng.cfg[2].cpl_delay = (3 * DEADLINE, 3 * DEADLINE + 10)
        await self.submit(0, self.job(0xE3, [p.dma(0xE3, 2), p.matmul(0xE3)]))
        await self.wait_idle()
