"""Software abort while gathered reads are outstanding.

A ring-0 job writes a keep list and runs long gathers on three channels
(every listed row of a large tensor, one-beat bursts, 40 to 100 cycles of
read latency) and a scatter on the fourth (W stalled), so that read bursts
are open and W beats are owed when software sets CTRL.abort. Checks: read
bursts were outstanding at the abort; no W beat of the job with a nonzero
strobe after the abort (its destinations and record slot); no scratchpad
write by the DMA or the vector unit after abort_req rose
(plus the same grace as the memory check) until the engines were idle;
every burst answered; ring 0 halted; the fault record and IRQ_STATUS match
the model (SW_ABORT, the job's id); no completion record; after
RING_CTRL.restart a new gather job matches the model.
"""

import pyuvm

from env.nh_gather_abort import NhGatherAbortTest

CONFIGS = ("smallcell",)
SEED_GATHER_ABORT = 0xAB6A


@pyuvm.test()
class TestGatherAbort(NhGatherAbortTest):
    """CTRL.abort with gathered reads outstanding."""

    SEED = SEED_GATHER_ABORT
