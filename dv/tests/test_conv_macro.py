"""Random INT8 convolution and depthwise convolution on the macrocell.

The macrocell counterpart of test_conv_random and test_dwconv_random, with
fewer cases: kernels 1 to 3 with stride and dilation 1 to 2 in H and W
(drawn independently), batch 1 or 2, output pixels over several row tiles of
32, input channels 8, 16 or 24 with the halo inserted by the DMA (pad byte =
input zero point) or any C pre-padded to an 8-byte pixel pitch, output
channels over one or two column blocks of 16 with an edge, both weight
layouts, depthwise with C up to 40, zero points, bias, requantization, INT8
and INT32 outputs. Model, and INT32 results bit for bit against
onnxruntime's ConvInteger.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig

CONFIG = "macrocell"
SEED_CONV_MACRO = 0xC0F2
CONV_LIMITS = {"hw": 12, "c": 20, "n": 24, "batch": 2}
DW_LIMITS = {"hw": 12, "c": 40, "batch": 2}


@pyuvm.test()
class TestConvMacro(NhBaseTest):
    """Random convolutions and depthwise convolutions on the macrocell."""

    SEED = SEED_CONV_MACRO
    CYCLE_LIMIT = 800_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.stressed(rd_lat=(2, 20), wr_lat=(1, 12))

    async def body(self):
        cases = []
        for i in range(5):
            fields = {"out_fmt": "int32"} if i < 2 else {}
            if i == 0:
                fields.update(halo_dma=True, c=24, sh=2, sw=1, dh=1, dw=2)
            p = NhArrayCase.params("conv", self.rng, self.cfg, CONV_LIMITS, **fields)
            cases.append(NhArrayCase("conv", self.rng, p))
        for i in range(3):
            fields = {"out_fmt": "int32"} if i == 0 else {}
            if i == 1:
                fields.update(halo_dma=True, c=40)
            p = NhArrayCase.params("dwconv", self.rng, self.cfg, DW_LIMITS, **fields)
            cases.append(NhArrayCase("dwconv", self.rng, p))
        checked = await self.run_array_cases(cases)
        self.logger.info(f"{len(cases)} convolutions, {checked} INT32 results checked")
