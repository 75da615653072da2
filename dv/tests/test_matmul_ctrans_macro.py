"""Transposed MATMUL output (C_TRANS) in the macrocell, where a drain
vector carries two rows (VEC_LANES / ARRAY_COLS = 2), so that each output
column gets two consecutive elements per vector and an odd row count leaves
a half vector; against the model and NumPy.

Cases: the single-query attention's scores (grouped, rows = tokens, one
column per head for 16 heads, GROUP_K 64, INT32), with an odd token count
and with a head mask and a keep list of odd COUNT; a plain MATMUL with an
odd M and N below the array's columns in INT8 and FP32; grouped high-plane
scores. Every element of each output column is checked against NumPy, the
bytes after each column's last element against their previous values, and
the memory image against the model.
"""

import pyuvm

from env.nh_matmul_mode_test import NhMatmulModeTest

CONFIG = "macrocell"
TIMEOUT_S = 1800
SEED_MM_CTRANS_MACRO = 0xC7A6


@pyuvm.test()
class TestMatmulCtransMacro(NhMatmulModeTest):
    """C_TRANS with two rows per drain vector."""

    SEED = SEED_MM_CTRANS_MACRO
    CYCLE_LIMIT = 600_000
    INIT_LIMIT = 40_000
    SA, SB, SP, SC = 0x00000, 0x20000, 0x21000, 0x22000

    async def body(self):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        await self.log_desc()
        job = 0x90
        await self.run_case(job, "scores, odd token count", 2 * rows + 1, cols, cols * 64,
                            grouped=True, group_k=64, c_trans=True)
        await self.run_case(job + 1, "scores with head mask and keep list", 3 * rows, cols,
                            cols * 64, grouped=True, group_k=64, c_trans=True,
                            mask=0b1011_0110_1110_1011, count=2 * rows + 7)
        await self.run_case(job + 2, "int8, odd M", rows + 3, cols - 3, 40, c_trans=True,
                            out_fmt="int8")
        await self.run_case(job + 3, "fp32, odd M", 2 * rows - 1, 5, 24, c_trans=True,
                            out_fmt="fp32")
        await self.run_case(job + 4, "grouped high-plane scores", rows + 1, cols, cols * 32,
                            grouped=True, group_k=32, a_plane=1, c_trans=True)
