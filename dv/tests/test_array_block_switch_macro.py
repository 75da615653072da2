"""No empty k-step at column-block boundaries (macrocell, 32x16 array).

The requirements' operand sequencer swaps its operand buffers at tile
boundaries without bubbles. The first tile of each column block also needs
the block's B zero points, which the specification's operand sequencer
reads as a zero-point group of eight slots on the B side (the A side waits).
On the macrocell the fetch runs at full rate, so nothing hides that group.
As in test_array_no_bubble_macro (uncontended scratchpad, B placed without
A/B bank conflicts, 128 or more k-steps per tile, whole output words), a read-only monitor
counts the cycles without a valid k-step at row 0 between a command's first
and last k-step; the count must be zero. MATMULs of three column blocks
(INT8 and INT32 output) and of two blocks with 256 k-steps per tile; results
against the model and onnxruntime.
"""

import pyuvm

from env.nh_array_test import NhArrayTest
from env.nh_mem_config import NhMemConfig

CONFIG = "macrocell"
SEED_BLOCK_SWITCH_MACRO = 0xB10D
ROWS = 32
COLS = 16
SPECS = [
    ("three column blocks, edge row tile, INT8", "matmul",
     dict(m=2 * ROWS + 8, n=3 * COLS, k=128, a_kmajor=False, b_kmajor=False, out_fmt="int8")),
    ("three column blocks, INT32", "matmul",
     dict(m=ROWS, n=3 * COLS, k=128, a_kmajor=False, b_kmajor=False, out_fmt="int32")),
    ("two column blocks, 256 k-steps", "matmul",
     dict(m=2 * ROWS, n=2 * COLS - 8, k=256, a_kmajor=False, b_kmajor=False)),
]  # yapf: disable


@pyuvm.test()
class TestArrayBlockSwitchMacro(NhArrayTest):
    """No empty k-step when a command moves to its next column block."""

    SEED = SEED_BLOCK_SWITCH_MACRO
    CYCLE_LIMIT = 400_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet()

    async def body(self):
        await self.run_no_bubble(SPECS)
