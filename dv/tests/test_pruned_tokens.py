"""A multi-layer job with token pruning, and its dense version, against
the model.

The job of the pruned-layer tests without the QKV head mask: three layers
of QKV projection, IMP_ADD for the importance streams, FFN and scatter
over 48 tokens, token and head selects after layers 1 and 2, later layers
gathering only kept rows and computing M = COUNT rows (QKV and both FFN
matmuls). Checks: records and memory against the model, no read of a
pruned row after its select, fewer bytes and cycles than the dense job
(both printed).
"""

import pyuvm

from env.nh_pruned_layers import NhPrunedLayersTest

CONFIGS = ("smallcell",)
SEED_PRUNED_TOKENS = 0x9A7F


@pyuvm.test()
class TestPrunedTokens(NhPrunedLayersTest):
    """Token pruning over three layers, and the dense job."""

    SEED = SEED_PRUNED_TOKENS
    HEAD_MASK = False
