"""MATMUL with a transposed FP8 output (C_TRANS with OUT_F8) against the
model, the conversion rules and float64 NumPy.

Descriptors, jobs and numerics, "FP8 outputs", Storage: an FP8 output has
one-byte elements exactly as INT8 output, so with C_TRANS element ``(m,
n)`` is stored at ``C + n*C_stride + m`` (the whole-column words of the
transposed store, its masks and row groups those of INT8). Cases: M and N
that leave edge tiles in both directions (not multiples of the array's rows
and columns), one row, one column, and M above two tile rows, from INT8,
BF16 and FP8 inputs, both FP8 formats; each with its FP32 twin, also
transposed (``NhFp8OutTest``), each output region copied back whole with
the spare bytes of its C stride. Checks: every record OK, the memory image
against the model bit for bit (spare bytes unchanged), each FP8 result
against the table conversion of the stored FP32 twin, and each result
within the float64 and onnxruntime bounds. The macrocell runs the first and the last
shape.
"""

import pyuvm

from env.nh_fp8_array_case import NhFp8ArrayCase
from env.nh_fp8_out_test import NhFp8OutTest
from env.nh_fp_array_case import NhFpArrayCase
from env.nh_mem_config import NhMemConfig

CONFIGS = ("smallcell", "macrocell")
SEED_FP8_OUT_CTRANS = 0xF8C7


@pyuvm.test()
class TestFp8OutCtrans(NhFp8OutTest):
    """Transposed FP8-output MATMULs with edge tiles."""

    SEED = SEED_FP8_OUT_CTRANS
    CYCLE_LIMIT = 1_000_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig(rd_lat=(2, 30), wr_lat=(2, 30), r_stall=0.1, w_stall=0.2)

    async def body(self):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        shapes = [(rows + 1, cols + 3, 24, "int8", "e4m3"), (2 * rows + 3, cols - 1, 9, "bf16",
                                                              "e5m2"),
                  (1, 5, 16, "e4m3", "e4m3"), (7, 1, 40, "e5m2", "e5m2"),
                  (3 * rows + 1, 2 * cols + 1, 8, "e4m3", "e5m2")]
        if self.cfg.name == "macrocell":
            shapes = [shapes[0], shapes[-1]]  # edge tiles; three tile rows
        cases = []
        for m, n, k, in_name, fmt in shapes:
            fields = dict(m=m, n=n, k=k, out_fmt=fmt, clip=None)
            limits = {"m": m, "n": n, "k": k}
            if in_name in ("int8", "bf16"):
                p = NhFpArrayCase.fp_params("matmul", self.rng, self.cfg, in_fmt=in_name,
                                            limits=limits, **fields)
                case = NhFpArrayCase("matmul", self.rng, p)
            else:
                p = NhFp8ArrayCase.fp8_params("matmul", self.rng, self.cfg, in_name,
                                              limits=limits, specials=2, **fields)
                case = NhFp8ArrayCase("matmul", self.rng, p)
            case.p["c_trans"] = True
            cases.append(case)
        classes = await self.run_twin_cases(cases)
        self.logger.info(f"{len(cases)} transposed FP8-output matmuls: {classes}")
