"""INT8 layers with FP32 and BF16 outputs (the floating-point output path).

MATMUL, CONV and DWCONV with random INT8 operands (signed and unsigned, A
and per-column B zero points), INT32 bias, per-column FP32 scale (some
negative) and a random shift byte, which this path ignores: ``f =
fl(wrap32(acc + bias))``, ``v = fl(f * scale)``, stored as FP32 or as
``bf16(v)`` (Descriptors, jobs and numerics, "Floating-point output path").
The memory image must match the model bit for bit; each result must lie
within two roundings of the float64 value of the exact accumulator, and
within the same bound around onnxruntime's MatMulInteger and ConvInteger
accumulators.
"""

import pyuvm

from env.nh_fp_array_case import NhFpArrayCase
from env.nh_fp_test import NhFpTest
from env.nh_mem_config import NhMemConfig

SEED_INT8_FP_OUT = 0x18F0


@pyuvm.test()
class TestInt8FpOutputs(NhFpTest):
    """INT8 MATMUL, CONV and DWCONV with FP32 and BF16 outputs."""

    SEED = SEED_INT8_FP_OUT
    CYCLE_LIMIT = 500_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        cases = []
        for kind in ("matmul", "conv", "dwconv"):
            for out_fmt in ("fp32", "bf16"):
                p = NhFpArrayCase.fp_params(kind, self.rng, self.cfg, in_fmt="int8",
                                            out_fmt=out_fmt)
                cases.append(NhFpArrayCase(kind, self.rng, p))
        await self.run_fp_cases(cases)
