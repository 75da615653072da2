"""Software abort and deadline expiry of a MANY (prefill) ATTN job in each
phase, against the model.

The command: NIBBLE keys with a threshold that flags every (query, head)
row, the causal mask on, two query blocks and a partial one, a keep list,
IMP_EN, so that it has every phase. A reference run gives the cycles, from
the job's start, of the first high-plane K read (the fetch), the first QK^T
sub-command taken by the ARRAY engine (QK^T and pass 1), the first
low-plane read (the refetch), the first PV sub-command (pass 2 and PV), the
first ATT_IMP on the VECTOR engine (the importance pass) and nine tenths of
the command (the tail: the last pairs and the token stream). For each
phase one job is aborted by software (CTRL.abort when the phase's first
event is seen, or at the tail's point) and one by its deadline (the
JOB_BEGIN deadline set to the same point of the reference run). After
each abort: ring 0 halted, the model's fault record (SW_ABORT or DEADLINE
with the job's id), no write of the job (its output copies and record)
after the abort request, STATUS idle (the sequencer and its owned engines
idle); then RING_CTRL.restart and a normal MANY job whose outputs and table
image match the model.
"""

import pyuvm

from env.nh_attn_abort_test import NhAttnAbortTest
from env.nh_attn_many_test import NhAttnManyTest
from env.nh_attn_subcmd_monitor import NhAttnSubcmdMonitor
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
    # The fetch starts at the first K read; QK^T and pass 1, PV, and the
    # importance pass at their first sub-command on the ARRAY or VECTOR
    # engine (K and V stream together at the start, so V's first read marks
    # no later phase); the refetch at the first low-plane read.
    PHASES = ("fetch", "QK^T", "refetch", "PV", "importance", "tail")
    SUBCMDS = {"QK^T": "qk", "PV": "pv", "importance": "imp"}

    async def bring_up(self, enable=True):
        if getattr(self, "subcmds", None) is None:
            self.subcmds = NhAttnSubcmdMonitor(self.dut, self.env.clocks).start()
        await super().bring_up(enable)

    def ranges(self, c):
        return {"fetch": (c.k_mem, c.k_mem + c.t * c.k_ts),
                "refetch": (c.klo_mem, c.klo_mem + c.t * c.k_ts)}

    def phase_marks(self, c, first_rd, start):
        marks = super().phase_marks(c, first_rd, start)
        for phase, kind in self.SUBCMDS.items():
            marks[phase] = self.subcmds.first(kind, after=start)
        return marks

    async def wait_phase(self, c, phase, first_rd, start):
        if phase not in self.SUBCMDS:
            await super().wait_phase(c, phase, first_rd, start)
            return
        t0 = self.cycle
        while self.subcmds.first(self.SUBCMDS[phase], after=start) is None \
                and self.cycle - t0 < 200_000:
            await self.cycles(2)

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
