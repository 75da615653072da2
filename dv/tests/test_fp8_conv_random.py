"""Random FP8 convolutions and depthwise convolutions (E4M3 and E5M2) from
ring to memory against the model, float64 NumPy and onnxruntime.

Descriptors, jobs and numerics, ARRAY: an FP8 CONV or DWCONV stores one byte
per element with the INT8 formulas (C_PITCH at least C bytes, the K-major
weight row ``(ky*KW + kx)*C_PITCH + c``) and is the BF16 command on the
operands widened to BF16. For each format: CONV cases with the first three
pinning stride 2, dilation 2 and both, then random kernels of 1 to 3 by 1
to 3, strides and dilations of 1 or 2, batches of 1 or 2, halos inserted by
the DMA (pad byte 0x00, FP8 +0) or padded images at a pixel pitch rounded
up to 8 bytes, either weight layout; DWCONV cases (grouped mode, N = C)
with random geometry; random OUT_FMT of the floating-point path; special
codes (NaN, infinities, the largest finite value, subnormals, -0) in the
input of some cases. Each job's record must be OK, the memory image must
match the model bit for bit, and each result must lie within the bound of
the even/odd order around float64 NumPy and onnxruntime's FP32 Conv (ONNX
FP8 Cast for the operands), non-finite references giving the same NaN or
infinity.
"""

import pyuvm

from env.nh_fp8_array_case import NhFp8ArrayCase
from env.nh_fp_test import NhFpTest
from env.nh_mem_config import NhMemConfig

CONFIGS = ("smallcell", "macrocell")
SEED_FP8_CONV = 0xF8C0
CONV_CASES = 5
DWCONV_CASES = 3
PINNED = [dict(sh=2, sw=2, dh=1, dw=1), dict(sh=1, sw=1, dh=2, dw=2),
          dict(sh=2, sw=1, dh=1, dw=2)]


@pyuvm.test()
class TestFp8ConvRandom(NhFpTest):
    """Random strided and dilated FP8 CONV and DWCONV in both formats."""

    SEED = SEED_FP8_CONV
    CYCLE_LIMIT = 1_200_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        cases = []
        for fmt in ("e4m3", "e5m2"):
            for i in range(CONV_CASES):
                fields = dict(PINNED[i]) if i < len(PINNED) else {}
                fields["b_kmajor"] = bool(i % 2)
                fields["specials"] = int(self.rng.integers(1, 5)) if i % 3 == 2 else 0
                p = NhFp8ArrayCase.fp8_params("conv", self.rng, self.cfg, fmt,
                                              limits={"c": 12}, **fields)
                cases.append(NhFp8ArrayCase("conv", self.rng, p))
            for i in range(DWCONV_CASES):
                fields = {"specials": 2} if i == 1 else {}
                if i == 0:
                    fields.update(dh=2, dw=2)
                p = NhFp8ArrayCase.fp8_params("dwconv", self.rng, self.cfg, fmt, **fields)
                cases.append(NhFp8ArrayCase("dwconv", self.rng, p))
        jobs = await self.run_fp_cases(cases)
        self.sb.expect(jobs == len(cases), f"{jobs} of {len(cases)} jobs ran")
        kinds = {(c.kind, c.fmt, c.p["b_kmajor"], c.p["halo_dma"]) for c in cases}
        self.logger.info(f"{len(cases)} FP8 convolutions: {sorted(kinds)}")
