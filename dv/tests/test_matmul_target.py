"""Matmul target (macrocell): INT8 256x256x256 with operands resident.

A first job loads A [M][K], B [N][K] and the per-channel parameter records
into the scratchpad. The second job holds only the MATMUL, with per-channel
requantized INT8 output to the scratchpad. A read-only monitor of the ARRAY
issue port and completion gives the cycles from the command's issue
(``cmd_valid`` rising) to its completion (``array_cpl_valid``), which must
be at most 38,000 (32,768 ideal); the ARRAY engine's busy-cycle counter
(PERF_BUSY of ARRAY) must meet the target too, and the completion record's
cycle count and the empty k-step cycles at the array edge are printed. A
third job writes C back; the memory image is checked against the model and
the result against onnxruntime's MatMulInteger and the requantization
formula.
"""

import pyuvm

from env.nh_array_test import NhArrayTest
from env.nh_mem_config import NhMemConfig

CONFIG = "macrocell"
SEED_MATMUL_TARGET = 0x3800
TARGET_CYCLES = 38_000


@pyuvm.test()
class TestMatmulTarget(NhArrayTest):
    """INT8 256x256x256, operands resident: at most 38,000 cycles."""

    SEED = SEED_MATMUL_TARGET
    CYCLE_LIMIT = 400_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet()

    async def body(self):
        await self.run_matmul_target({}, TARGET_CYCLES, 32768, "MATMUL TARGET", "INT8 256x256x256")
