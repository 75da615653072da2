"""Every layout and signedness of INT8 GEMM, and INT32 wrap (smallcell).

Sixteen MATMULs, one per combination of A layout ([M][K] rows or [K][M]
K-major vectors), B layout ([N][K] or [K][N]), A signedness and B
signedness, with M, N and K drawn to leave edge tiles (M and N not multiples
of 4, K not a multiple of 8, K below 8 and above 64 among them), zero points
and per-channel requantization drawn per case, INT8 and INT32 outputs in
turn. Two further INT32 MATMULs take biases within a few thousand of the
int32 limits, so that the stored value wraps modulo 2^32 for some outputs,
and one INT8 MATMUL takes extreme operands (all bytes at the ends of their
range, zero points at the other end) with the largest multiplier, so that
outputs saturate. Model, and INT32 results bit for bit against
onnxruntime's MatMulInteger (plus the bias modulo 2^32).
"""

import itertools

import numpy as np
import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig

SEED_GEMM_LAYOUTS = 0x6E35
SHAPES = [(1, 1, 1), (5, 7, 9), (13, 6, 70), (4, 4, 8), (7, 9, 3), (10, 3, 17), (2, 11, 33),
          (9, 5, 64)]


def zp(rng, signed):
    return int(rng.integers(-128, 128) if signed else rng.integers(0, 256))


@pyuvm.test()
class TestGemmLayouts(NhBaseTest):
    """All A/B layouts and signednesses; INT32 wrap; saturation."""

    SEED = SEED_GEMM_LAYOUTS
    CYCLE_LIMIT = 500_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        cases = []
        combos = list(itertools.product((False, True), repeat=4))
        for i, (a_km, b_km, a_s, b_s) in enumerate(combos):
            m, n, k = SHAPES[i % len(SHAPES)]
            p = NhArrayCase.params("matmul", self.rng, self.cfg, m=m, n=n, k=k, a_kmajor=a_km,
                                   b_kmajor=b_km, a_signed=a_s, b_signed=b_s,
                                   a_zp=zp(self.rng, a_s),
                                   out_fmt="int32" if i % 2 else "int8")
            cases.append(NhArrayCase("matmul", self.rng, p))
        for sign in (1, -1):
            p = NhArrayCase.params("matmul", self.rng, self.cfg, m=6, n=5, k=24, bias=True,
                                   out_fmt="int32")
            case = NhArrayCase("matmul", self.rng, p)
            base = (1 << 31) - 1 if sign > 0 else -(1 << 31)
            case.bias_v = np.array([base - sign * int(v) for v in self.rng.integers(
                0, 4000, size=p["n"])], dtype=np.int64)
            cases.append(case)
        p = NhArrayCase.params("matmul", self.rng, self.cfg, m=5, n=6, k=40, a_signed=True,
                               b_signed=False, a_zp=127, out_fmt="int8", bias=False)
        case = NhArrayCase("matmul", self.rng, p)
        case.a[:] = -128
        case.b[:] = 255
        case.b_zp[:] = 0
        case.mult[:] = (1 << 31) - 1
        case.shift[:] = 0
        cases.append(case)
        checked = await self.run_array_cases(cases)
        self.logger.info(f"{len(cases)} matmuls, {checked} INT32 results checked against "
                         "onnxruntime")
