"""Random INT8 convolution from ring to memory against the model and
onnxruntime.

Random kernel size, stride and dilation, batch of one or two images, input
channels and output channels that leave edge tiles, halo padding inserted by
the DMA with the input zero point (or a pre-padded input at an 8-byte pixel
pitch), both weight layouts, zero points, bias, requantization, INT8 and
INT32 outputs. INT32 results are also checked bit for bit against
onnxruntime's ConvInteger.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig

SEED_CONV = 0xC0F1
CASES = 8


@pyuvm.test()
class TestConvRandom(NhBaseTest):
    """Random convolutions with stride, dilation, halo and batch."""

    SEED = SEED_CONV
    CYCLE_LIMIT = 600_000

    def mem_config(self):
        return NhMemConfig.stressed(rd_lat=(2, 20), wr_lat=(1, 12))

    async def body(self):
        cases = []
        for i in range(CASES):
            p = NhArrayCase.random_params("conv", self.rng, self.cfg,
                                          {"hw": 8, "c": 12, "n": 9})
            if i < 3:
                p = NhArrayCase.with_int32(p)
            cases.append(NhArrayCase("conv", self.rng, p))
        checked = await self.run_array_cases(cases)
        self.logger.info(f"{CASES} convolutions, {checked} INT32 results checked")
