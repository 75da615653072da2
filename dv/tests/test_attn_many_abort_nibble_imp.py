"""Software abort and deadline expiry of a MANY (prefill) ATTN job with
NIBBLE and IMP_EN in each phase, against the model, which runs every MANY
command as the attention sequencer page specifies it.

The command: NIBBLE keys with a threshold that flags every (query, head)
row, the causal mask on, two query blocks and a partial one, a keep list,
IMP_EN, so that it has every phase. A reference run gives the cycles, from
the job's start, of the high-plane K reads (the fetch), the first QK^T
sub-command taken by the ARRAY engine (QK^T and pass 1), the first
low-plane read (the refetch), the first PV sub-command (pass 2 and PV), the
first ATT_IMP on the VECTOR engine (the importance pass) and nine tenths of
the command (the tail: the last pairs and the token stream). For each
phase one job is aborted by software (CTRL.abort when the phase's first
event is seen, or at the tail's point) and one by its deadline (the
JOB_BEGIN deadline set to the phase's point of the reference run: in the
fetch its middle K read). After each abort: ring 0 halted, the model's
fault record (SW_ABORT or DEADLINE with the job's id), no write of the job
(its output copies and record) after the abort request, STATUS idle (the
sequencer and its owned engines idle), in the fetch phase at least one
read burst of K or V outstanding at the abort request; then
RING_CTRL.restart and a normal MANY job whose outputs and table image match
the model.
"""

import pyuvm

from env.nh_attn_many_abort_test import NhAttnManyAbortTest

CONFIGS = ("smallcell",)
SEED_ATTN_MANY_ABORT_NIBBLE_IMP = 0xAB3B
TOKENS = 36


@pyuvm.test()
class TestAttnManyAbortNibbleImp(NhAttnManyAbortTest):
    """Abort and deadline during each phase of a MANY ATTN with NIBBLE and
    IMP_EN."""

    SEED = SEED_ATTN_MANY_ABORT_NIBBLE_IMP
    ATTN_MANY = True
    # The fetch starts at the first K read; QK^T and pass 1, PV, and the
    # importance pass at their first sub-command on the ARRAY or VECTOR
    # engine (K and V stream together at the start, so V's first read marks
    # no later phase); the refetch at the first low-plane read.
    PHASES = ("fetch", "QK^T", "refetch", "PV", "importance", "tail")
    SUBCMDS = {"QK^T": "qk", "PV": "pv", "importance": "imp"}
    OUTSTANDING_PHASES = ("fetch",)

    def new_case(self):
        cfg = self.cfg
        tokens = sorted(int(i) for i in self.rng.choice(TOKENS, TOKENS - 8, replace=False))
        nq = 2 * cfg.array_rows + 1
        # Queries at list positions 16..24 of the 28 kept tokens.
        c = self.random_many_case(cfg.max_heads, 16, TOKENS, nq, tokens=tokens, nibble=True,
                                  imp=True, causal=True, q_pos0=len(tokens) - nq - 3)
        c.l_thr = self.threshold(c, "all")
        return self.place_many(c)
