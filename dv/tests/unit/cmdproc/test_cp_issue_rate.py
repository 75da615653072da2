"""Issue rate (command processor unit page, "Cycle budget"): engines always
ready. The queue is filled behind a FENCE that waits for a slow DMA0
command; when DMA0 completes, twelve commands rotating over DMA0..DMA3,
ARRAY and VECTOR must be offered one per cycle (the specification's one
command per cycle across engines), and twelve commands to DMA1 alone one
every second cycle. The test prints both figures and fails below them."""

import pyuvm
from cocotb.triggers import ClockCycles

from cp_base_test import CpBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CP_ISSUE = 0x1551
N_CMDS = 12
ROTATION = (0, 1, 2, 3, 4, 5)


@pyuvm.test()
class TestCpIssueRate(CpBaseTest):
    """One command per cycle across engines, one per two cycles on one."""

    SEED = SEED_CP_ISSUE
    USE_MODEL = False

    def configure(self):
        for e in range(self.p.PORTS):
            self.eng.cfg[e].ready_prob = 1.0
            self.eng.cfg[e].cpl_delay = (2, 6)

    async def burst(self, job_id, engines):
        slow_uid, slow = self.prog.dma(job_id, 0)
        self.eng.cfg[0].hold.add(slow_uid)
        body = [(slow_uid, slow), self.prog.ctrl(D.fence(job_id))]
        body += [self.prog.engine_cmd(job_id, engines[i % len(engines)])
                 for i in range(N_CMDS)]
        cmds = await self.submit(0, self.job(job_id, body))
        # Wait until the whole job sits in the queue (every descriptor up to
        # the JOB_END fetched), then release DMA0.
        mem = self.env.mem
        last = cmds[-1].addr
        await self.wait_for(lambda: any(r["last_cycle"] is not None and
                                        r["addr"] <= last < r["addr"] + r["beats"] * self.p.beat
                                        for r in mem.reads), "the job's fetch")
        await self.wait_for(lambda: self.sb.by_uid[slow_uid].accepted is not None, "DMA0 issue")
        await ClockCycles(self.dut.clk, 40)
        self.eng.release(slow_uid)
        await self.wait_idle()
        timed = [c for c in cmds if c.on_engine and c.uid != slow_uid]
        first = min(c.offered for c in timed)
        last_c = max(c.offered for c in timed)
        return len(timed), last_c - first + 1

    async def body(self):
        n, cycles = await self.burst(0x11, ROTATION)
        rate = n / cycles
        print(f"CP ISSUE TARGET: {n} commands over {len(ROTATION)} engines offered in {cycles} "
              f"cycles = {rate:.2f} per cycle (specification 1.00)")
        self.sb.expect(cycles <= n, f"{n} commands over {len(ROTATION)} engines took {cycles} "
                       "cycles, specification one per cycle")
        n1, cycles1 = await self.burst(0x12, (1,))
        print(f"CP SINGLE ENGINE TARGET: {n1} commands to DMA1 offered in {cycles1} cycles = "
              f"{n1 / cycles1:.2f} per cycle (specification 0.50)")
        self.sb.expect(cycles1 <= 2 * n1 - 1, f"{n1} commands to DMA1 took {cycles1} cycles, "
                       "specification one every second cycle")
