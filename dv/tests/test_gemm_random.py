"""Random INT8 GEMM from ring to memory against the model and onnxruntime.

Random M, N and K (edge tiles on every side of the 4x4 smallcell array),
both A and B layouts, signed and unsigned operands, per-tensor A and
per-column B zero points, bias, per-channel requantization with saturation,
clip, INT8 and INT32 outputs; the memory agent adds random latency, stalls,
reordering and interleaving. INT32 results are also checked bit for bit
against onnxruntime's MatMulInteger.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig

SEED_GEMM = 0x6E33
CASES = 10


@pyuvm.test()
class TestGemmRandom(NhBaseTest):
    """Random matmuls, INT8 and INT32 outputs, stressed memory."""

    SEED = SEED_GEMM
    CYCLE_LIMIT = 500_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        cases = []
        for i in range(CASES):
            p = NhArrayCase.random_params("matmul", self.rng, self.cfg)
            if i < 3:
                p = NhArrayCase.with_int32(p)
            cases.append(NhArrayCase("matmul", self.rng, p))
        checked = await self.run_array_cases(cases)
        self.logger.info(f"{CASES} matmuls, {checked} INT32 results checked against onnxruntime")
