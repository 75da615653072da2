"""Software abort in the middle of an INT4-weight tile's drain.

The rounds of test_abort_drain with INT4 weights (IN_FMT INT4): each
MATMUL tile is ARRAY_ROWS x 2*ARRAY_COLS outputs, drained as two halves of
ARRAY_COLS channels (Accumulator page, "INT4 tiles"), under drain
back-pressure from DMA traffic with the higher scratchpad priority.
CTRL.abort comes at a random point of the command's k-steps and drain; the
checks are those of the INT8 test: the SW_ABORT record, ring 0 halted, no
completion record, no vector-unit scratchpad write and no AXI write of the
result after the abort, and a clean INT4 MATMUL after the restart against
the model and onnxruntime (weights widened to int8).
"""

import pyuvm

from env.nh_abort_drain import NhAbortDrainTest

SEED_INT4_ABORT_DRAIN = 0xAD84


@pyuvm.test()
class TestInt4AbortDrain(NhAbortDrainTest):
    """CTRL.abort during an INT4 tile's two-half drain, then a clean MATMUL."""

    SEED = SEED_INT4_ABORT_DRAIN
    IN_FMT = "int4"
