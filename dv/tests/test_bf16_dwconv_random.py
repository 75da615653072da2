"""Random BF16 depthwise convolution against the model, float64 NumPy and
onnxruntime.

Channels map to array columns in grouped mode; each channel's sum runs over
its kernel taps in row-major order with the even/odd partial sums of
Descriptors, jobs and numerics, "BF16 accumulation" (the model's reading:
the k of the partial sums is the tap ``ky*KW + kx``). Random kernels,
strides, dilations, batches, halos and every output format of the
floating-point path. The memory image must match the model bit for bit;
each result must lie within the bound of the order around float64 NumPy
and around onnxruntime's FP32 grouped Conv on the exactly widened operands
(the CPU provider has no BF16 Conv kernel).
"""

import pyuvm

from env.nh_fp_array_case import NhFpArrayCase
from env.nh_fp_test import NhFpTest
from env.nh_mem_config import NhMemConfig

SEED_BF16_DWCONV = 0xBFD0
CASES = 8


@pyuvm.test()
class TestBf16DwconvRandom(NhFpTest):
    """Random BF16 depthwise convolutions."""

    SEED = SEED_BF16_DWCONV
    CYCLE_LIMIT = 500_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        pinned = [dict(sh=2, sw=2, dh=1, dw=1), dict(sh=1, sw=1, dh=2, dw=2, kh=3, kw=3)]
        cases = []
        for i in range(CASES):
            fields = pinned[i] if i < len(pinned) else {}
            p = NhFpArrayCase.fp_params("dwconv", self.rng, self.cfg, **fields)
            cases.append(NhFpArrayCase("dwconv", self.rng, p))
        await self.run_fp_cases(cases)
