"""MANY (prefill) ATTN with KV_STREAM (keys and values streamed through
per-chunk buffers) on random shapes against the model, with the AXI read
bytes of K and V against the attention sequencer page's traffic formula
(section "Streamed keys and values (KV_STREAM)").

Each job runs one MANY ATTN command with KV_STREAM: random H and D, T up to
MAX_TOKENS (every fourth job MAX_TOKENS, most beyond what the resident MANY
work area holds: the test expects at least two such jobs and one that
keeps MAX_TOKENS tokens), query counts of one row, a partial block, whole
blocks and whole blocks with a partial one, Q_POS0 (a list position with a
keep list), CAUSAL on and off, no keep list, a random one, every token or
one token, head masks with pruned heads, INT8 and BF16 outputs, random
zero points and K and V channels; the memory adds random latency, stalls
on every channel (R and B back-pressure included), reordering and
interleaving. O (every query row) is copied to memory and the whole memory
image is compared with the model bit for bit. NIBBLE and IMP_EN, which the
streamed form does not build, are drawn on some jobs: they must complete
with DESC_ERR (DESC faults log only) and read no K or V. Jobs are drawn
until the cycle budget is spent.
"""

import pyuvm

from env.nh_attn_stream_random import NhAttnStreamRandomTest

CONFIGS = ("smallcell",)
SEED_ATTN_MANY_STREAM = 0x3A5E


@pyuvm.test()
class TestAttnManyStreamRandom(NhAttnStreamRandomTest):
    """MANY attention with KV_STREAM: random shapes up to MAX_TOKENS keys,
    query counts, causal mask, keep lists, head masks, output formats, K and
    V read bytes."""

    SEED = SEED_ATTN_MANY_STREAM
    CYCLE_LIMIT = 3_000_000
    # Core cycles of ATTN jobs (the test stops drawing jobs once the jobs run
    # so far have spent it, or after MAX_JOBS).
    CYCLE_BUDGET = {"smallcell": 250_000}
    MAX_JOBS = 16
