"""A multi-layer pruned job with token and head pruning, and its dense
version, against the model.

The job of the pruned-layer tests (Descriptors, jobs and numerics: keep
lists, head masks, SELECT-class commands): three layers of QKV
projection, IMP_ADD for the importance streams, FFN and scatter over 48
tokens and 4 heads, token and head selects after layers 1 and 2, later
layers gathering only kept rows with M = COUNT and the QKV projection
skipping the columns of pruned heads (HM_N). Checks: records and memory
against the model, no read of a pruned row after its select, fewer bytes
and cycles than the dense job (both printed).
"""

import pyuvm

from env.nh_pruned_layers import NhPrunedLayersTest

CONFIGS = ("smallcell",)
SEED_PRUNED = 0x9A7E


@pyuvm.test()
class TestPrunedLayers(NhPrunedLayersTest):
    """Token and head pruning over three layers, and the dense job."""

    SEED = SEED_PRUNED
    HEAD_MASK = True
