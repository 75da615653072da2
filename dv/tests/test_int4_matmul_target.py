"""INT4-weight matmul target (macrocell): 256x256x256 with operands resident.

As test_matmul_target, with INT4 weights (IN_FMT INT4): a first job loads
A [M][K] (INT8), B as 128 packed rows of 256 bytes (two output channels per
byte) and the per-channel parameter records into the scratchpad; the
second job holds only the MATMUL, with per-channel requantized INT8 output
to the scratchpad. A read-only monitor of the ARRAY issue port and
completion gives the cycles from the command's issue to its completion,
which must be at most 19,000 (16,384 ideal at 1,024 MACs per cycle); the
ARRAY engine's busy-cycle counter must meet the target too. A third job
writes C back; the memory image is checked against the model and the
result against onnxruntime's MatMulInteger on the weights widened to int8
and the requantization formula.
"""

import pyuvm

from env.nh_array_test import NhArrayTest
from env.nh_mem_config import NhMemConfig

CONFIG = "macrocell"
SEED_INT4_MATMUL_TARGET = 0x1900
TARGET_CYCLES = 19_000


@pyuvm.test()
class TestInt4MatmulTarget(NhArrayTest):
    """INT4-weight 256x256x256, operands resident: at most 19,000 cycles."""

    SEED = SEED_INT4_MATMUL_TARGET
    CYCLE_LIMIT = 300_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet()

    async def body(self):
        await self.run_matmul_target({"in_fmt": "int4"}, TARGET_CYCLES, 16384, "INT4 MATMUL TARGET",
                                     "INT4-weight 256x256x256")
