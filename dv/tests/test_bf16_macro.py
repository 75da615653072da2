"""BF16 layers on the macrocell: edge tiles of the 32x16 array.

Two output rows per drain vector (32 lanes over 16 columns), PE pairs along
the 16 columns and partial tiles in M and N: a BF16 MATMUL of 37 x 21 x 11
with FP32 output, one of 70 x 40 x 20 with BF16 output, a convolution with
stride 2 and a depthwise convolution of 20 channels with dilation 2 (INT8
output with clip), and an INT8 MATMUL with FP32 output. The memory image
must match the model bit for bit and each result lie within the bound of
the even/odd order around float64 NumPy and onnxruntime's FP32 MatMul and
Conv on the exactly widened operands (MatMulInteger for the INT8 layer).
"""

import pyuvm

from env.nh_fp_array_case import NhFpArrayCase
from env.nh_fp_test import NhFpTest
from env.nh_mem_config import NhMemConfig

CONFIG = "macrocell"
TIMEOUT_S = 1800
SEED_BF16_MACRO = 0xBF32


@pyuvm.test()
class TestBf16Macro(NhFpTest):
    """BF16 MATMUL, CONV and DWCONV with edge tiles on the macrocell."""

    SEED = SEED_BF16_MACRO
    CYCLE_LIMIT = 400_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        specs = [
            ("matmul", "bf16", dict(m=37, n=21, k=11, out_fmt="fp32")),
            ("matmul", "bf16", dict(m=70, n=40, k=20, out_fmt="bf16", a_kmajor=False,
                                    b_kmajor=True)),
            ("conv", "bf16", dict(sh=2, sw=2, out_fmt="fp32", c=12, n=18, halo_dma=False)),
            ("dwconv", "bf16", dict(dh=2, dw=2, out_fmt="int8", c=20, halo_dma=False,
                                    clip=(-90, 80), out_signed=True)),
            ("matmul", "int8", dict(m=45, n=19, k=30, out_fmt="fp32")),
        ]
        cases = []
        for kind, in_fmt, fields in specs:
            p = NhFpArrayCase.fp_params(kind, self.rng, self.cfg, in_fmt=in_fmt, **fields)
            cases.append(NhFpArrayCase(kind, self.rng, p))
        await self.run_fp_cases(cases)
