"""MATMUL with a transposed output (mode word C_TRANS) against the model and
NumPy.

Output element (m, n) is stored at C + n*C_stride + m*size. Cases: INT32,
INT8 and FP32 outputs (and BF16, against the model), M and N that leave
edge tiles in both directions (not multiples of the array's rows and
columns, one row, one column), a C stride with spare bytes after each
column, a keep list (COUNT rows per column), and the single-query
attention's case: grouped, rows = tokens, one column per head, INT32
scores, with a head mask. Every element of each output column is checked
against NumPy, the bytes between columns against their previous values, and
the memory image against the model.
"""

import pyuvm

from env.nh_matmul_mode_test import NhMatmulModeTest

CONFIGS = ("smallcell",)
SEED_MM_CTRANS = 0xC7A5


@pyuvm.test()
class TestMatmulCtrans(NhMatmulModeTest):
    """Transposed MATMUL output in every output format, edge tiles."""

    SEED = SEED_MM_CTRANS
    CYCLE_LIMIT = 400_000

    async def body(self):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        await self.log_desc()
        job = 0x80
        shapes = [(rows + 1, cols + 3, 24), (2 * rows + 3, cols - 1, 9), (1, 5, 16),
                  (7, 1, 40)]
        for fmt in ("int32", "int8", "fp32"):
            for m, n, k in shapes:
                await self.run_case(job, f"{fmt} {m}x{n}", m, n, k, c_trans=True, out_fmt=fmt)
                job += 1
        await self.run_case(job, "bf16", rows + 2, cols + 1, 12, c_trans=True, out_fmt="bf16")
        await self.run_case(job + 1, "keep list", 3 * rows + 1, 3, 16, c_trans=True, count=5)
        # Single-query scores: rows = tokens, column = head, group = head dim.
        await self.run_case(job + 2, "grouped scores", 4 * rows + 2, cols, cols * 16,
                            grouped=True, group_k=16, c_trans=True)
        await self.run_case(job + 3, "grouped scores with head mask and keep list",
                            3 * rows + 3, cols, cols * 16, grouped=True, group_k=16,
                            c_trans=True, mask=0b1010, count=2 * rows + 1)
        await self.run_case(job + 4, "grouped nibble scores", 2 * rows + 1, cols, cols * 16,
                            grouped=True, group_k=16, a_plane=1, c_trans=True)
