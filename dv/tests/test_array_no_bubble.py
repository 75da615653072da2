"""Back-to-back tiles without empty k-steps (smallcell).

The requirements' operand sequencer swaps its double-buffered operand
registers at tile boundaries without bubbles. With the scratchpad
uncontended (quiet memory, so the DMA is idle while the array runs), a
read-only monitor on the array edge counts, for each multi-tile command, the
cycles between its first and its last k-step in which row 0 receives no
k-step with valid A and B operands; the count must be zero. The commands have
K (MATMUL) or C (CONV) a multiple of 8, since the specification declares a
shorter last group fetch-bound, A and B K-contiguous, and each MATMUL's B
placed so that, in the operand sequencer's specified slot order, no A read
meets a B read in one bank (the specification declares each such conflict,
and the conflicts of K-major operands, a lost cycle). One column block and
several row tiles, three column blocks of 64 k-steps per tile (B zero points
loaded per block; shorter tiles are test_array_block_switch), INT8 and INT32
outputs, and a 3x3 convolution with the DMA's halo. The tile
and k-step counts are checked against the specification, the results
against the model and onnxruntime.
"""

import pyuvm

from env.nh_array_test import NhArrayTest
from env.nh_mem_config import NhMemConfig

SEED_NO_BUBBLE = 0xB0B1
ROWS = 4
COLS = 4
CONV = dict(batch=1, kh=3, kw=3, sh=1, sw=1, dh=1, dw=1, halo_dma=True, c=16, pad=(1, 1, 1, 1))
SPECS = [
    ("row tiles of one column block", "matmul",
     dict(m=8 * ROWS, n=COLS, k=64, a_kmajor=False, b_kmajor=False)),
    ("three column blocks, edge row tile", "matmul",
     dict(m=4 * ROWS + ROWS // 2, n=3 * COLS, k=64, a_kmajor=False, b_kmajor=False)),
    ("row tiles, INT32 output", "matmul",
     dict(m=6 * ROWS, n=COLS, k=32, a_kmajor=False, b_kmajor=False, out_fmt="int32")),
    ("3x3 convolution, halo by the DMA", "conv",
     dict(CONV, n=COLS, h=ROWS + 3, w=ROWS + 1, b_kmajor=False)),
]  # yapf: disable


@pyuvm.test()
class TestArrayNoBubble(NhArrayTest):
    """No empty k-step between the first and last k-step of a command."""

    SEED = SEED_NO_BUBBLE
    CYCLE_LIMIT = 400_000

    def mem_config(self):
        return NhMemConfig.quiet()

    async def body(self):
        await self.run_no_bubble(SPECS)
