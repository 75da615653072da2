"""Deadline expiry while gathered reads are outstanding.

The job of the software-abort case (a keep list, three long gathers of
one-beat bursts at 40 to 100 cycles of latency, a scatter with W stalled)
runs under a JOB_BEGIN deadline that expires in the middle of the gathers.
Checks as for the software abort: read bursts outstanding when abort_req
rose; no W beat of the job with a nonzero strobe and no scratchpad write by
the DMA or the vector unit after it; every burst answered;
ring 0 halted; the fault record matches the model (DEADLINE, the job's
id); no completion record; after the restart a new gather job matches the
model.
"""

import pyuvm

from env.nh_gather_abort import NhGatherAbortTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_GATHER_DEADLINE = 0xDEAD
DEADLINE = 4000


@pyuvm.test()
class TestGatherDeadline(NhGatherAbortTest):
    """Deadline expiry with gathered reads outstanding."""

    SEED = SEED_GATHER_DEADLINE
    ABORT_SRC = D.FLT_DEADLINE

    def deadline(self):
        return DEADLINE

    async def trigger(self, job):
        await self.env.irq.wait_level("irq_fault", 1)
        return self.env.irq.rises("irq_fault")[0]
