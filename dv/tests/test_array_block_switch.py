"""No empty k-step at column-block boundaries of short tiles (smallcell).

The requirements' operand sequencer swaps its operand buffers at tile
boundaries without bubbles; the first tile of every column block also needs
that block's B zero points, which the specification's operand sequencer
reads as a zero-point group on the B side before the block. With tiles of 32
k-steps the fetch has little slack to hide that group. As in
test_array_no_bubble (uncontended scratchpad, B placed without A/B bank
conflicts), a read-only monitor counts the cycles without a valid k-step at
row 0 between a command's first and last k-step; the count must be zero.
MATMULs of three column blocks with INT8 and INT32 outputs; results against
the model and onnxruntime.
"""

import pyuvm

from env.nh_array_test import NhArrayTest
from env.nh_mem_config import NhMemConfig

SEED_BLOCK_SWITCH = 0xB10C
ROWS = 4
COLS = 4
SPECS = [
    ("three column blocks, 32 k-steps, INT8", "matmul",
     dict(m=4 * ROWS, n=3 * COLS, k=32, a_kmajor=False, b_kmajor=False, out_fmt="int8")),
    ("three column blocks, 32 k-steps, INT32", "matmul",
     dict(m=4 * ROWS, n=3 * COLS, k=32, a_kmajor=False, b_kmajor=False, out_fmt="int32")),
]  # yapf: disable


@pyuvm.test()
class TestArrayBlockSwitch(NhArrayTest):
    """No empty k-step when a command moves to its next column block."""

    SEED = SEED_BLOCK_SWITCH
    CYCLE_LIMIT = 200_000

    def mem_config(self):
        return NhMemConfig.quiet()

    async def body(self):
        await self.run_no_bubble(SPECS)
