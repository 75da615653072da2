"""Random CONV and DWCONV with INT4 weights from ring to memory against the
model and onnxruntime.

Random strided and dilated convolutions (kernel up to 3x3, stride and
dilation up to 2, batch up to 2, halo padding by the DMA or in memory, both
B layouts) and depthwise convolutions, with INT4 weights packed two
channels per byte (Descriptors, jobs and numerics, "INT4 weights"), signed
and unsigned activations and weights, 4-bit zero points, INT8 and INT32
outputs, under the memory agent's random latency and back-pressure. The
memory image is checked against the model; INT32 results bit for bit
against onnxruntime's ConvInteger on the weights widened to int8 or uint8
(depthwise through one ConvInteger per channel group), INT8 results through
the requantization formula.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig

CONFIGS = ("smallcell", "macrocell")
SEED_INT4_CONV = 0x2404
CASES = {"smallcell": (6, 4), "macrocell": (2, 2)}


@pyuvm.test()
class TestInt4ConvRandom(NhBaseTest):
    """Random INT4-weight convolutions and depthwise convolutions."""

    SEED = SEED_INT4_CONV
    CYCLE_LIMIT = 600_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        n_conv, n_dw = CASES[self.cfg.name]
        limits = {"n": 4 * self.cfg.array_cols + 1, "c": 16, "hw": 7}
        cases = []
        for i in range(n_conv):
            p = NhArrayCase.params("conv", self.rng, self.cfg, limits, in_fmt="int4")
            if i == 0:
                p = NhArrayCase.with_int32(p)
            cases.append(NhArrayCase("conv", self.rng, p))
        for i in range(n_dw):
            p = NhArrayCase.params("dwconv", self.rng, self.cfg, limits, in_fmt="int4")
            if i == 0:
                p = NhArrayCase.with_int32(p)
            cases.append(NhArrayCase("dwconv", self.rng, p))
        checked = await self.run_array_cases(cases)
        self.logger.info(f"{n_conv} INT4 convolutions and {n_dw} depthwise convolutions, "
                         f"{checked} INT32 results checked against onnxruntime")
