"""Random BF16 convolution from ring to memory against the model, float64
NumPy and onnxruntime.

Random kernels of 1 to 3 by 1 to 3, strides and dilations of 1 or 2,
batches of 1 or 2, channel counts, halos inserted by the DMA (a pixel of
2C bytes a multiple of 8) or padded images at a pixel pitch rounded up to
8 bytes, weights [N][K] (the K-major layout is in the BF16 K-major test),
FP32 bias and scale and every output format
of the floating-point path. Element offsets are doubled for BF16 while
C_PITCH and the strides stay in bytes (Descriptors, jobs and numerics,
"Element size"); the K-major weight row is ``(ky*KW + kx)*(C_PITCH/2) +
c``. The memory image must match the model bit for bit; each result must
lie within the bound of the even/odd order around float64 NumPy and around
onnxruntime's FP32 Conv on the exactly widened operands (the CPU provider
has no BF16 Conv kernel).
"""

import pyuvm

from env.nh_fp_array_case import NhFpArrayCase
from env.nh_fp_test import NhFpTest
from env.nh_mem_config import NhMemConfig

SEED_BF16_CONV = 0xBFC0
CASES = 8


@pyuvm.test()
class TestBf16ConvRandom(NhFpTest):
    """Random strided and dilated BF16 convolutions."""

    SEED = SEED_BF16_CONV
    CYCLE_LIMIT = 600_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        # The first cases pin stride 2 with dilation 1, dilation 2 with
        # stride 1, and both.
        pinned = [dict(sh=2, sw=2, dh=1, dw=1), dict(sh=1, sw=1, dh=2, dw=2),
                  dict(sh=2, sw=1, dh=1, dw=2)]
        cases = []
        for i in range(CASES):
            fields = dict(pinned[i]) if i < len(pinned) else {}
            fields["b_kmajor"] = False
            p = NhFpArrayCase.fp_params("conv", self.rng, self.cfg, limits={"c": 12},
                                        **fields)
            cases.append(NhFpArrayCase("conv", self.rng, p))
        await self.run_fp_cases(cases)
