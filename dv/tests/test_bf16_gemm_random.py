"""Random BF16 GEMM from ring to memory against the model, float64 NumPy and
onnxruntime.

Random M, N and K (edge tiles on every side of the 4x4 smallcell array),
K-contiguous A [M][K] and B [N][K] (the K-major layouts are in the BF16
K-major test), BF16 operands with exponents spread over +-3 octaves,
FP32 bias (or none), per-column FP32 scale, and every output format of the
floating-point path (FP32, BF16, INT32, INT8 with zero point, saturation
and clip); the memory agent adds random latency, stalls, reordering and
interleaving. The memory image must match the model bit for bit (even/odd
partial sums, one rounding per step, Descriptors, jobs and numerics, "BF16
accumulation"); each result must also lie within the error bound of that
order around float64 NumPy, and around onnxruntime's FP32 MatMul. The
onnxruntime CPU provider has no BF16 MatMul kernel, so the BF16 operands
are widened to FP32 exactly and onnxruntime runs FP32 in its own order (the
bound adds that order's error).
"""

import pyuvm

from env.nh_fp_array_case import NhFpArrayCase
from env.nh_fp_test import NhFpTest
from env.nh_mem_config import NhMemConfig

SEED_BF16_GEMM = 0xBF16
CASES = 10


@pyuvm.test()
class TestBf16GemmRandom(NhFpTest):
    """Random BF16 matmuls, every output format, stressed memory."""

    SEED = SEED_BF16_GEMM
    CYCLE_LIMIT = 500_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        outs = ("fp32", "bf16", "int32", "int8")
        cases = []
        for i in range(CASES):
            fields = {"out_fmt": outs[i]} if i < len(outs) else {}
            fields.update(a_kmajor=False, b_kmajor=False)
            p = NhFpArrayCase.fp_params("matmul", self.rng, self.cfg, **fields)
            cases.append(NhFpArrayCase("matmul", self.rng, p))
        await self.run_fp_cases(cases)
