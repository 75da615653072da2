"""Software abort and deadline expiry of a MANY (prefill) ATTN job in each
phase, against the model, on the MANY this release's sequencer builds.

The command: the causal mask on, two query blocks and a partial one, a keep
list (so that K and V are gathered), INT8 keys, no NIBBLE, no IMP_EN. A
reference run gives the cycles, from the job's start, of the K reads (the
fetch), the first QK^T sub-command taken by the ARRAY engine (QK^T and
pass 1), the first PV sub-command (pass 2 and PV) and nine tenths of the
command (the tail: the last pairs). For each phase one job is aborted by
software (CTRL.abort when the phase's first event is seen: in the fetch the
first K read; in the tail at the tail's point) and one by its deadline
(the JOB_BEGIN deadline set to the phase's point of the reference run: in
the fetch its middle K read). After each abort: ring 0 halted, the model's
fault record (SW_ABORT or DEADLINE with the job's id), no write of the job
(its output copy and record) after the abort request, STATUS idle (the
sequencer and its owned engines idle), and in the fetch phase at least one
read burst of K or V outstanding at the abort request (the requirements'
corner case of an abort with gathered reads outstanding); then
RING_CTRL.restart and a normal MANY job whose output matches the model.
The phases of NIBBLE and IMP_EN (the refetch, the importance pass) are
test_attn_many_abort_nibble_imp's.
"""

import pyuvm

from env.nh_attn_many_abort_test import NhAttnManyAbortTest

CONFIGS = ("smallcell",)
SEED_ATTN_MANY_ABORT = 0xAB3A
TOKENS = 36


@pyuvm.test()
class TestAttnManyAbort(NhAttnManyAbortTest):
    """Abort and deadline during each phase of a MANY ATTN."""

    SEED = SEED_ATTN_MANY_ABORT
    # The fetch starts at the first K read; QK^T and pass 1, and PV at
    # their first sub-command on the ARRAY engine (K and V stream together
    # at the start, so V's first read marks no later phase).
    PHASES = ("fetch", "QK^T", "PV", "tail")
    SUBCMDS = {"QK^T": "qk", "PV": "pv"}
    OUTSTANDING_PHASES = ("fetch",)

    def new_case(self):
        cfg = self.cfg
        tokens = sorted(int(i) for i in self.rng.choice(TOKENS, TOKENS - 8, replace=False))
        nq = 2 * cfg.array_rows + 1
        # Queries at list positions 16..24 of the 28 kept tokens.
        c = self.random_many_case(cfg.max_heads, 16, TOKENS, nq, tokens=tokens, causal=True,
                                  q_pos0=len(tokens) - nq - 3)
        return self.place_many(c)
