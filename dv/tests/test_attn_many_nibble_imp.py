"""MANY (prefill) ATTN with NIBBLE or IMP_EN on random shapes against the
model, which runs every MANY command as the attention sequencer page
specifies it.

The jobs are those of test_attn_many_random (random H, D, T, query counts,
Q_POS0, the causal mask, keep lists, head masks, INT8 and BF16 outputs,
zero points, channels; stressed memory), each with NIBBLE, IMP_EN or both
in turn. NIBBLE keys come with a threshold that flags no (query, head)
row, about half of them or every row, in turn, and each threshold kind
drawn must give its flagged set in the model; IMP_EN clears the tables
before the command and copies their image out after it. O and the table
image are copied to memory and the whole memory image is compared with the
model bit for bit. Jobs are drawn until the cycle budget is spent.
"""

import pyuvm

from env.nh_attn_many_random import NhAttnManyRandomTest

CONFIGS = ("smallcell", "macrocell")
SEED_ATTN_MANY_NIBBLE_IMP = 0x3A4F
# NIBBLE and IMP_EN of the jobs, in turn.
EXTENSIONS = ((True, False), (False, True), (True, True))


@pyuvm.test()
class TestAttnManyNibbleImp(NhAttnManyRandomTest):
    """MANY attention with nibble planes and importance: random shapes,
    query counts, causal mask, keep lists, head masks."""

    SEED = SEED_ATTN_MANY_NIBBLE_IMP
    ATTN_MANY = True
    # Core cycles of ATTN jobs per configuration (the test stops drawing jobs
    # once the jobs run so far have spent it, or after MAX_JOBS).
    CYCLE_BUDGET = {"smallcell": 60_000, "macrocell": 30_000}
    MAX_JOBS = 24

    def extensions(self, n):
        return EXTENSIONS[n % len(EXTENSIONS)]
