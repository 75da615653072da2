"""Random INT8 depthwise convolution from ring to memory against the model
and onnxruntime.

Random kernel, stride, dilation, batch and channel count (edge tiles), halo
padding by the DMA, per-channel B zero points, bias, requantization, INT8 and
INT32 outputs. INT32 results are also checked bit for bit against
onnxruntime's ConvInteger with one group per channel.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig

SEED_DWCONV = 0xD3C7
CASES = 8


@pyuvm.test()
class TestDwconvRandom(NhBaseTest):
    """Random depthwise convolutions."""

    SEED = SEED_DWCONV
    CYCLE_LIMIT = 500_000

    def mem_config(self):
        return NhMemConfig.stressed(rd_lat=(2, 20), wr_lat=(1, 12))

    async def body(self):
        cases = []
        for i in range(CASES):
            p = NhArrayCase.random_params("dwconv", self.rng, self.cfg, {"hw": 9, "c": 13})
            if i < 3:
                p = NhArrayCase.with_int32(p)
            cases.append(NhArrayCase("dwconv", self.rng, p))
        checked = await self.run_array_cases(cases)
        self.logger.info(f"{CASES} depthwise convolutions, {checked} INT32 results checked")
