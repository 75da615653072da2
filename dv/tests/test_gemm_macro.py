"""Random INT8 GEMM on the macrocell (32x16 array) from ring to memory.

The macrocell counterpart of test_gemm_random, with fewer cases: M up to 80
and N up to 40 (several row tiles and column blocks, edge tiles in both), K
up to 88 (edge groups of K), all four layouts of A and B and all four
signednesses, A and per-column B zero points, bias, per-channel
requantization, clip, INT8 and INT32 outputs, on stressed memory. Model, and
INT32 results bit for bit against onnxruntime's MatMulInteger.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig

CONFIG = "macrocell"
SEED_GEMM_MACRO = 0x6E34
LIMITS = {"m": 80, "n": 40, "k": 88}
# (A_KMAJOR, B_KMAJOR, A signed, B signed, INT32 output) of the first cases.
FORCED = [
    (False, False, True, True, True),
    (True, False, False, True, False),
    (False, True, True, False, True),
    (True, True, False, False, False),
    (False, False, False, True, False),
    (True, True, True, True, True),
]


@pyuvm.test()
class TestGemmMacro(NhBaseTest):
    """Random matmuls on the macrocell, stressed memory."""

    SEED = SEED_GEMM_MACRO
    CYCLE_LIMIT = 600_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        cases = []
        for i in range(8):
            fields = {}
            if i < len(FORCED):
                a_km, b_km, a_s, b_s, wide = FORCED[i]
                fields = dict(a_kmajor=a_km, b_kmajor=b_km, a_signed=a_s, b_signed=b_s,
                              out_fmt="int32" if wide else "int8")
                # Zero points are drawn for the drawn signedness: redraw them.
                fields["a_zp"] = int(self.rng.integers(-128, 128) if a_s else
                                     self.rng.integers(0, 256))
            p = NhArrayCase.params("matmul", self.rng, self.cfg, LIMITS, **fields)
            if i == len(FORCED):
                p.update(m=33, n=17, k=9)
            cases.append(NhArrayCase("matmul", self.rng, p))
        checked = await self.run_array_cases(cases)
        self.logger.info(f"{len(cases)} matmuls, {checked} INT32 results checked against "
                         "onnxruntime")
