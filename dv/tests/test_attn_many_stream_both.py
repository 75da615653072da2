"""The same MANY (prefill) ATTN commands in the resident form and with
KV_STREAM (keys and values streamed): identical results, each against the
model.

Random commands that the resident MANY work area holds (H, D, T up to 48,
query counts of one row, a partial block, whole blocks and more, Q_POS0,
CAUSAL on and off, no keep list, a random one, every token or one token,
head masks, INT8 and BF16 outputs, zero points, K and V channels; stressed
memory), each run twice with the same operands, placement, O fill and
channels: once without KV_STREAM and once with it. Each job's memory image
is compared with the model bit for bit; the two O copies (every query row,
the pruned heads' fill included) must be equal byte for byte; the
streamed run's K and V read bytes and bursts match the attention sequencer
page's traffic formula.
"""

import pyuvm

from env.nh_attn_stream_both_test import NhAttnStreamBothTest

CONFIGS = ("smallcell",)
SEED_ATTN_MANY_STREAM_BOTH = 0x3A5F


@pyuvm.test()
class TestAttnManyStreamBoth(NhAttnStreamBothTest):
    """MANY attention in both forms: identical O."""

    SEED = SEED_ATTN_MANY_STREAM_BOTH
    CYCLE_LIMIT = 2_000_000
    CYCLE_BUDGET = {"smallcell": 120_000}
    MAX_JOBS = 10
