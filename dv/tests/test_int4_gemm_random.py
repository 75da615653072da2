"""Random MATMUL with INT4 weights from ring to memory against the model and
onnxruntime.

Random M, N (odd counts included, so the last packed byte carries one
channel) and K, both A and B layouts, signed and unsigned activations and
weights, per-tensor A and per-channel 4-bit B zero points (record byte 9
bits 3:0, bits 7:4 random), bias, per-channel requantization with
saturation, clip, INT8 and INT32 outputs, under the memory agent's random
latency, stalls, reordering and interleaving (Descriptors, jobs and
numerics, "INT4 weights"). The memory image is checked against the model;
INT32 results bit for bit against onnxruntime's MatMulInteger on the weights
widened to int8 or uint8, INT8 results through the requantization formula
applied to onnxruntime's accumulators.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig

CONFIGS = ("smallcell", "macrocell")
SEED_INT4_GEMM = 0x1404
CASES = {"smallcell": 10, "macrocell": 3}


@pyuvm.test()
class TestInt4GemmRandom(NhBaseTest):
    """Random INT4-weight matmuls, INT8 and INT32 outputs, stressed memory."""

    SEED = SEED_INT4_GEMM
    CYCLE_LIMIT = 500_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        cases = []
        cols = self.cfg.array_cols
        # Shapes up to three INT4 column blocks (2*ARRAY_COLS channels each)
        # and a few row tiles, edge tiles on every side.
        limits = {"m": 3 * self.cfg.array_rows + 3, "n": 6 * cols + 1, "k": 40}
        count = CASES[self.cfg.name]
        for i in range(count):
            p = NhArrayCase.params("matmul", self.rng, self.cfg, limits, in_fmt="int4")
            if i < 2:
                p = NhArrayCase.with_int32(p)
            cases.append(NhArrayCase("matmul", self.rng, p))
        checked = await self.run_array_cases(cases)
        self.logger.info(f"{count} INT4-weight matmuls, {checked} INT32 results checked "
                         "against onnxruntime")
