"""In-order issue per engine, out of order across engines (command processor
unit page, "Hazard rules" and "Issue pipeline"): four jobs of random
commands over DMA0..DMA3, ARRAY and VECTOR, with random FENCE flags and
FENCE descriptors, FTAB_LOAD followed by VEC (implicit hazard), semaphore
pairs whose wait comes before and after the signal in ring order, random
cmd_ready back-pressure per engine and random completion delays, the rings
doorbelled in random chunks while the jobs run. The scoreboard checks every
acceptance against the ordering rules; the test also requires that younger
commands overtook older commands of other engines (a stalled engine does
not block the others) and that every job writes its record."""

import pyuvm
from cocotb.triggers import ClockCycles

from cp_base_test import CpBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CP_ORDER = 0x0D0E
ENGINES = (0, 1, 2, 3, 4, 5)
VECTOR = D.DEFS["NH_ENG_VECTOR"]


@pyuvm.test()
class TestCpOrder(CpBaseTest):
    """Per-engine order, cross-engine overtaking, fences and hazards."""

    SEED = SEED_CP_ORDER
    USE_MODEL = False
    RING_SIZES = (48, 8)

    def configure(self):
        for e in range(self.p.PORTS):
            cfg = self.eng.cfg[e]
            cfg.ready_prob = float(self.rng.uniform(0.2, 0.95))
            lo = int(self.rng.integers(1, 10))
            cfg.cpl_delay = (lo, lo + int(self.rng.integers(5, 80)))

    def other_engine(self, eng):
        return int(self.rng.choice([e for e in ENGINES if e != eng]))

    def plain(self, job, fence_ok=True, exclude=None):
        eng = int(self.rng.choice([e for e in ENGINES if e != exclude]))
        fence = fence_ok and self.rng.random() < 0.1
        return self.prog.engine_cmd(job, eng, fence=fence)

    def job_body(self, job):
        body = []
        sem = 0
        while len(body) < 22:
            kind = self.rng.random()
            if kind < 0.15:
                # Wait before its signal in ring order: nothing between may
                # wait for the waiter (no fence, not the waiter's engine).
                w_eng = int(self.rng.choice(ENGINES))
                s_eng = self.other_engine(w_eng)
                body.append(self.prog.engine_cmd(job, w_eng, wait=sem))
                for _ in range(int(self.rng.integers(0, 4))):
                    body.append(self.plain(job, fence_ok=False, exclude=w_eng))
                body.append(self.prog.engine_cmd(job, s_eng, signal=sem))
                sem = (sem + 1) % 16
            elif kind < 0.3:
                s_eng = int(self.rng.choice(ENGINES))
                body.append(self.prog.engine_cmd(job, s_eng, signal=sem))
                for _ in range(int(self.rng.integers(0, 4))):
                    body.append(self.plain(job))
                body.append(self.prog.engine_cmd(job, self.other_engine(s_eng), wait=sem))
                sem = (sem + 1) % 16
            elif kind < 0.38:
                body.append(self.prog.vec(job, D.OP_FTAB_LOAD))
                body.append(self.plain(job, exclude=VECTOR))
                body.append(self.prog.vec(job))
            elif kind < 0.43:
                body.append(self.prog.ctrl(D.fence(job)))
            else:
                body.append(self.plain(job))
        return body

    async def body(self):
        jobs = [0x21, 0x22, 0x23, 0x24]
        items = []
        for job in jobs:
            items += self.job(job, self.job_body(job))
        # Doorbell in random chunks while the queue drains.
        pos = 0
        while pos < len(items):
            n = int(self.rng.integers(1, 12))
            while self.placed[0] + n - self._retired_total() >= self.RING_SIZES[0]:
                await self.wait_cycles(16)
            self.place(0, items[pos:pos + n])
            await self.doorbell(0)
            pos += n
            await self.wait_cycles(int(self.rng.integers(5, 150)))
        await self.wait_idle()
        self.logger.info(f"{self.sb.ooo_pairs} younger commands overtook older ones of other "
                         "engines")
        self.sb.expect(self.sb.ooo_pairs > 0, "no command overtook an older one of another "
                       "engine")

    def _retired_total(self):
        return sum(1 for c in self.sb.cmds if c.ring == 0 and c.retired is not None)

    async def wait_cycles(self, n):
        await ClockCycles(self.dut.clk, n)
