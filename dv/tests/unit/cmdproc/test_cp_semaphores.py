"""Semaphores, fences and JOB_END (command processor unit page,
"Semaphores", "CTRL commands and jobs"; Descriptors, jobs and numerics):

* job 1 signals semaphore 3 twice and waits on it once, so a count of one
  is left; job 2 waits on semaphore 3 before the command that signals it:
  the wait must not issue before that signal completes (cleared at
  JOB_BEGIN);
* a count of three taken by three waiters on three engines, a NOP that
  signals and a NOP that waits;
* a FENCE descriptor and a FENCE flag behind a slow DMA0 command: nothing
  younger is offered before it completes;
* JOB_END behind a slow command and a slow B response: the record is
  requested only after every older command completed, and the JOB_END
  retires and ``cp_irq_done`` pulses only after the B response; a JOB_END
  without IRQ_EN pulses nothing.

Records, ring registers and fault events are checked against the reference
model; the ordering rules by the scoreboard on every acceptance."""

import pyuvm
from cocotb.triggers import ClockCycles

from cp_base_test import CpBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CP_SEM = 0x5E3A


@pyuvm.test()
class TestCpSemaphores(CpBaseTest):
    """Semaphore counts, clearing, fences and the record's ordering."""

    SEED = SEED_CP_SEM

    def configure(self):
        for e in range(self.p.PORTS):
            self.eng.cfg[e].ready_prob = 0.6
            self.eng.cfg[e].cpl_delay = (2, 30)
        self.env.mem.wr_lat = (40, 90)

    def after(self, a, b, what):
        """Command ``a`` offered after command ``b`` completed."""
        ca, cb = self.sb.by_uid[a], self.sb.by_uid[b]
        ok = ca.offered is not None and cb.completed is not None and ca.offered > cb.completed
        self.sb.expect(ok, f"{what}: {ca.name} offered in {ca.offered}, {cb.name} completed in "
                       f"{cb.completed}")

    async def body(self):
        p = self.prog
        # Job 1: two signals, one wait: semaphore 3 ends the job at one.
        s1 = p.dma(0x31, 1, signal=3)
        s2 = p.dma(0x31, 1, signal=3)
        w1 = p.dma(0x31, 2, wait=3)
        await self.submit(0, self.job(0x31, [s1, s2, w1]))
        await self.wait_idle()
        # Job 2: the wait comes first in ring order, its signal later on
        # another engine with a long completion.
        self.eng.cfg[4].cpl_delay = (120, 160)
        w2 = p.dma(0x32, 2, wait=3)
        sig = p.matmul(0x32, signal=3)
        await self.submit(0, self.job(0x32, [w2, sig]))
        await self.wait_idle()
        self.after(w2[0], sig[0], "semaphore 3 not cleared at JOB_BEGIN")
        self.eng.cfg[4].cpl_delay = (2, 30)
        # Job 3: a count of three, three waiters; NOP signal and NOP wait.
        sigs = [p.dma(0x33, 0, signal=5) for _ in range(3)]
        waits = [p.dma(0x33, e, wait=5) for e in (1, 2, 3)]
        nop_sig = p.ctrl(D.nop(0x33, signal=7))
        nop_wait_src = p.matmul(0x33, signal=8)
        nop_wait = p.ctrl(D.nop(0x33, wait=8))
        after_nop = p.dma(0x33, 1, wait=7)
        body3 = waits[:1] + sigs + waits[1:] + [nop_sig, nop_wait_src, nop_wait, after_nop]
        await self.submit(0, self.job(0x33, body3, irq=False))
        await self.wait_idle()
        for w in waits:
            self.sb.expect(self.sb.by_uid[w[0]].accepted is not None, "semaphore 5 waiter idle")
        # Job 4: FENCE descriptor and FENCE flag behind a held DMA0 command,
        # then a JOB_END behind a slow DMA3 command.
        slow = p.dma(0x34, 0)
        self.eng.cfg[0].hold.add(slow[0])
        fast = p.dma(0x34, 1)
        fenced = p.dma(0x34, 2)
        slow2 = p.dma(0x34, 0)
        self.eng.cfg[0].hold.add(slow2[0])
        flagged = p.matmul(0x34, fence=True)
        last = p.dma(0x34, 3)
        body4 = [slow, fast, p.ctrl(D.fence(0x34)), fenced, slow2, flagged, last]
        await self.submit(0, self.job(0x34, body4))
        await self.wait_for(lambda: self.sb.by_uid[slow[0]].accepted is not None, "DMA0")
        await ClockCycles(self.dut.clk, 200)
        self.sb.expect(self.sb.by_uid[fenced[0]].offered is None,
                       "command behind a FENCE offered while DMA0 runs")
        self.eng.release(slow[0])
        await self.wait_for(lambda: self.sb.by_uid[slow2[0]].accepted is not None, "DMA0 again")
        await ClockCycles(self.dut.clk, 150)
        self.sb.expect(self.sb.by_uid[flagged[0]].offered is None,
                       "command with the FENCE flag offered while DMA0 runs")
        self.eng.cfg[3].cpl_delay = (200, 240)
        self.eng.release(slow2[0])
        await self.wait_idle()
        self.after(fenced[0], slow[0], "FENCE descriptor")
        self.after(flagged[0], slow2[0], "FENCE flag")
        self.after(flagged[0], fast[0], "FENCE flag")
