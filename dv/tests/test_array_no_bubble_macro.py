"""Back-to-back tiles without empty k-steps (macrocell, 32x16 array).

test_array_no_bubble on the macrocell: four OPA and two OPB operand lanes read one
word each per cycle at full rate, so the fetch has no slack and every lost
grant would show. Quiet memory (the DMA is idle while the array runs), B
placed without A/B bank conflicts in the operand sequencer's specified slot
order, 128 k-steps per tile (the accumulator specification lets tiles of up
to about 70 k-steps wait for a bank credit, and declares the bank conflicts
of convolution pixels a lost cycle each, so neither is required here); a
read-only monitor counts the cycles without a valid k-step at row 0 between
each command's first and last k-step, which must be zero. Output rows are
whole words (N a multiple of 8), since the specification's scratchpad
grants nothing in the cycle a partial write (read-modify-write) of the
vector unit takes the bank, so partial output words contend with the
operand reads. Row tiles of one
column block, edge rows and columns, INT32 output (commands of several column
blocks are test_array_block_switch_macro); tile and k-step counts against
the specification, results against the model and onnxruntime.
"""

import pyuvm

from env.nh_array_test import NhArrayTest
from env.nh_mem_config import NhMemConfig

CONFIG = "macrocell"
SEED_NO_BUBBLE_MACRO = 0xB0B2
ROWS = 32
COLS = 16
SPECS = [
    ("row tiles of one column block", "matmul",
     dict(m=4 * ROWS, n=COLS, k=128, a_kmajor=False, b_kmajor=False)),
    ("edge row tile, edge columns", "matmul",
     dict(m=2 * ROWS + 8, n=COLS - 8, k=128, a_kmajor=False, b_kmajor=False)),
    ("row tiles, INT32 output", "matmul",
     dict(m=3 * ROWS, n=COLS, k=128, a_kmajor=False, b_kmajor=False, out_fmt="int32")),
]  # yapf: disable


@pyuvm.test()
class TestArrayNoBubbleMacro(NhArrayTest):
    """No empty k-step between the first and last k-step of a command."""

    SEED = SEED_NO_BUBBLE_MACRO
    CYCLE_LIMIT = 400_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet()

    async def body(self):
        await self.run_no_bubble(SPECS)
