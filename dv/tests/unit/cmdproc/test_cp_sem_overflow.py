"""Semaphore saturation (command processor unit page, "Semaphores";
Descriptors, jobs and numerics, common header): 256 NOPs signal semaphore
2 in one job, so the last signal finds the count at 255. With DESC at log
severity the count saturates, a DESC event carries the mask of the
overflowed semaphores (bit 2) and the job's record has status DESC_ERR; a
DMA command with the FENCE flag waiting on semaphore 2 after the NOPs still
issues (without the fence it may take the count before the last signals,
which is legal and avoids the overflow). The record
and ring registers against the reference model; the event's info from the
specification's fault table (the mask of the overflowed semaphores)."""

import pyuvm

from cp_base_test import CpBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_CP_SEM_OVF = 0x0F1F
SIGNALS = 256


@pyuvm.test()
class TestCpSemOverflow(CpBaseTest):
    """A 256th signal saturates and is a descriptor error."""

    SEED = SEED_CP_SEM_OVF
    RING_SIZES = (300, 8)
    CYCLE_LIMIT = 400_000

    def configure(self):
        self.env.faults.set_severity(D.FLT_DESC, D.SEV_LOG)
        self.model.faults.sev[D.FLT_DESC] = D.SEV_LOG

    async def body(self):
        p = self.prog
        job_id = 0x3C
        body = [p.ctrl(D.nop(job_id, signal=2)) for _ in range(SIGNALS)]
        # FENCE: the wait may take the count only after every signal.
        body.append(p.dma(job_id, 1, wait=2, fence=True))
        await self.submit(0, self.job(job_id, body))
        desc_ev = [e for e in self.model.faults.events if e.src == D.FLT_DESC]
        if len(desc_ev) == 1:
            desc_ev[0].info = 1 << 2
        else:
            self.sb.error(f"model gave {len(desc_ev)} DESC events")
        await self.wait_idle(limit=200_000)
