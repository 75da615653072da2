"""Software abort and deadline expiry of a MANY (prefill) ATTN job with
KV_STREAM (keys and values streamed) in each phase, against the model.

The command: the causal mask on, two query blocks and a partial one, a keep
list (K and V gathered per chunk and pair), two heads of dimension 16,
KV_STREAM. A reference run gives the cycles, from the job's start, of the
first K read (the first pair's pass-1 fetch), the first QK^T sub-command
taken by the ARRAY engine, the first grouped PV of a chunk (pass 2 of the
first pair, while its K is fetched again) and nine tenths of the command
(the tail: the last pairs' fetches and passes). For each phase one job is
aborted by software (CTRL.abort at the phase's first event, in the tail at
its point) and one by its deadline (the JOB_BEGIN deadline set to the
phase's point of the reference run: in the fetch its middle K read, which
lies in a middle pair since every pair fetches its chunks). The memory
agent stalls every channel and reorders. After each abort: ring 0 halted,
the model's fault record (SW_ABORT or DEADLINE with the job's id), no
write of the job (its O copy and record) after the abort request, STATUS
idle, in the fetch phase at least one K or V read burst outstanding at the
abort request; then RING_CTRL.restart and a normal streamed job whose O
matches the model.
"""

import pyuvm

from env.nh_attn_many_abort_test import NhAttnManyAbortTest

CONFIGS = ("smallcell",)
SEED_ATTN_MANY_STREAM_ABORT = 0xAB3C
TOKENS = 40
# Two heads: six pairs, so that the eight aborted jobs and their reruns stay
# within a few minutes of CPU (pairs run one after the other).
HEADS = 2


@pyuvm.test()
class TestAttnManyStreamAbort(NhAttnManyAbortTest):
    """Abort and deadline during each phase of a streamed MANY ATTN."""

    SEED = SEED_ATTN_MANY_STREAM_ABORT
    ATTN_MANY = True
    PHASES = ("fetch", "QK^T", "PV", "tail")
    SUBCMDS = {"QK^T": "qk", "PV": "gpv"}
    OUTSTANDING_PHASES = ("fetch",)

    def new_case(self):
        cfg = self.cfg
        tokens = sorted(int(i) for i in self.rng.choice(TOKENS, TOKENS - 8, replace=False))
        nq = 2 * cfg.array_rows + 1
        c = self.random_many_case(HEADS, 16, TOKENS, nq, tokens=tokens, causal=True,
                                  q_pos0=len(tokens) - nq - 3, kv_stream=True)
        return self.place_many(c)
