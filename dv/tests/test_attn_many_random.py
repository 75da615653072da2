"""MANY (prefill) ATTN on random shapes against the model, as this release's
attention sequencer builds it (no NIBBLE, no IMP_EN; the model runs that
set too, so a job that ends with DESC_ERR fails).

Each job runs one MANY ATTN command: random H, D and T, a random query count
(partial query blocks of ARRAY_ROWS included), a random Q_POS0 (with a keep
list a list position with Q_POS0 + NQ at most COUNT), the causal mask on or
off, no keep list, a random keep list, every token or one token, head masks
with pruned heads, INT8 and BF16 outputs, random zero points and K and V
channels. The memory agent adds random latency, stalls, reordering and
interleaving (R and B back-pressure included). O (every query row, with the
bytes of pruned heads, which keep their previous content) is copied to
memory and the whole memory image is compared with the model bit for bit.
Jobs are drawn until the cycle budget is spent. DESC faults log only, so
that every job runs whatever its status. The macrocell runs a smaller
budget of small commands. MANY with NIBBLE or IMP_EN is
test_attn_many_nibble_imp's.
"""

import pyuvm

from env.nh_attn_many_random import NhAttnManyRandomTest

CONFIGS = ("smallcell", "macrocell")
SEED_ATTN_MANY = 0x3A4E


@pyuvm.test()
class TestAttnManyRandom(NhAttnManyRandomTest):
    """MANY attention: random shapes, query counts, causal mask, keep lists,
    head masks, output formats."""

    SEED = SEED_ATTN_MANY
    # Core cycles of ATTN jobs per configuration (the test stops drawing jobs
    # once the jobs run so far have spent it, or after MAX_JOBS). Every job
    # runs the whole command (none ends early with DESC_ERR): the smallcell's
    # 24 jobs take about 53,000 cycles.
    CYCLE_BUDGET = {"smallcell": 60_000, "macrocell": 42_000}
    MAX_JOBS = 24
