"""Software abort and deadline expiry of an ATTN job in each phase, against
the model.

A reference run of a NIBBLE ATTN that flags every row (so that it has all
its phases) gives the cycles, from the job's start, of the first high-plane
K read (pass 1), the first low-plane read (refetch), the first V read
(pass 2 and PV) and the command's completion (the tail: the last PV and
the importance pass run in the last tenth). Then, for each phase, one job
is aborted by software (CTRL.abort when the phase's first read burst is
seen, or at nine tenths of the reference span) and one by its deadline (the
JOB_BEGIN deadline set to the same point of the reference run). After each
abort: ring 0 halted, the fault record of the model (SW_ABORT or DEADLINE
with the job's id), no write of the job (its output copies and record)
after the abort request, STATUS idle; then RING_CTRL.restart and a normal
ATTN job whose outputs and table image match the model.
"""

import pyuvm

from env.nh_attn_abort_test import NhAttnAbortTest
from env.nh_attn_test import f32_bits
from env.nh_mem_config import NhMemConfig

CONFIGS = ("smallcell",)
SEED_ATTN_ABORT = 0xAB07


@pyuvm.test()
class TestAttnAbort(NhAttnAbortTest):
    """Abort and deadline during each ATTN phase."""

    SEED = SEED_ATTN_ABORT
    CYCLE_LIMIT = 900_000

    def mem_config(self):
        return NhMemConfig(rd_lat=(10, 30), wr_lat=(5, 20), r_stall=0.05, w_stall=0.05)

    def new_case(self):
        c = self.random_case(self.cfg.max_heads, 16, 40, nibble=True, imp=True,
                             l_thr=f32_bits(0.5))
        return self.place(c)

    async def body(self):
        await self.run_phases(0x60)
