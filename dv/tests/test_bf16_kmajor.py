"""BF16 operands in the K-major layouts.

Descriptors, jobs and numerics defines BF16 for every ARRAY layout: MATMUL
with A_KMAJOR (A stored [K][M]), B_KMAJOR (B stored [K][N]) or both, and
CONV with B_KMAJOR (weight row ``(ky*KW + kx)*(C_PITCH/2) + c``, the model's
reading of "Element size"), element offsets doubled and strides in bytes.
Each case is its own job; the memory image must match the model bit for bit
and each result lie within the bound of the even/odd order around float64
NumPy and onnxruntime's FP32 MatMul and Conv on the widened operands.
"""

import pyuvm

from env.nh_fp_array_case import NhFpArrayCase
from env.nh_fp_test import NhFpTest
from env.nh_mem_config import NhMemConfig

SEED_BF16_KMAJOR = 0xBFA7


@pyuvm.test()
class TestBf16Kmajor(NhFpTest):
    """BF16 MATMUL with K-major A and B, CONV with K-major weights."""

    SEED = SEED_BF16_KMAJOR
    CYCLE_LIMIT = 400_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        specs = [("matmul", dict(a_kmajor=True, b_kmajor=False)),
                 ("matmul", dict(a_kmajor=False, b_kmajor=True)),
                 ("matmul", dict(a_kmajor=True, b_kmajor=True)),
                 ("conv", dict(b_kmajor=True, out_fmt="fp32"))]
        cases = []
        for kind, fields in specs:
            p = NhFpArrayCase.fp_params(kind, self.rng, self.cfg, **fields)
            cases.append(NhFpArrayCase(kind, self.rng, p))
        await self.run_fp_cases(cases)
