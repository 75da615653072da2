"""Software abort and deadline expiry of a MANY (prefill) ATTN job in each
phase, against the model.

The command: NIBBLE keys with a threshold that flags every (query, head)
row, the causal mask on, two query blocks and a partial one, a keep list,
IMP_EN, so that it has every phase. A reference run gives the cycles, from
the job's start, of the first high-plane K read (QK^T and pass 1), the
first low-plane read (refetch), the first V read (pass 2 and PV) and nine
tenths of the command (the tail: the last PV and the importance stream).
For each phase one job is aborted by software (CTRL.abort when the phase's
first read burst is seen, or at the tail's point) and one by its deadline
(the JOB_BEGIN deadline set to the same point of the reference run). After
each abort: ring 0 halted, the model's fault record (SW_ABORT or DEADLINE
with the job's id), no write of the job (its output copies and record)
after the abort request, STATUS idle (the sequencer and its owned engines
idle); then RING_CTRL.restart and a normal MANY job whose outputs and table
image match the model.
"""

import pyuvm

from env.nh_attn_abort_test import NhAttnAbortTest
from env.nh_attn_many_test import NhAttnManyTest
from env.nh_mem_config import NhMemConfig

CONFIGS = ("smallcell",)
SEED_ATTN_MANY_ABORT = 0xAB3A
TOKENS = 36


class _ManyAbortBase(NhAttnAbortTest, NhAttnManyTest):
    """The phase-abort sequence on MANY commands."""


@pyuvm.test()
class TestAttnManyAbort(_ManyAbortBase):
    """Abort and deadline during each phase of a MANY ATTN."""

    SEED = SEED_ATTN_MANY_ABORT
    CYCLE_LIMIT = 1_500_000

    def mem_config(self):
        return NhMemConfig(rd_lat=(10, 30), wr_lat=(5, 20), r_stall=0.05, w_stall=0.05)

    def new_case(self):
        cfg = self.cfg
        tokens = sorted(int(i) for i in self.rng.choice(TOKENS, TOKENS - 8, replace=False))
        nq = 2 * cfg.array_rows + 1
        # Queries at list positions 16..24 of the 28 kept tokens.
        c = self.random_many_case(cfg.max_heads, 16, TOKENS, nq, tokens=tokens, nibble=True,
                                  imp=True, causal=True, q_pos0=len(tokens) - nq - 3)
        c.l_thr = self.threshold(c, "all")
        return self.place_many(c)

    def command_descs(self, job, c):
        return self.many_descs(job, c)

    def command_outputs(self, job, c):
        return self.many_outputs_out(job, c)

    async def body(self):
        await self.run_phases(0x60)
