"""MATMUL with HM_N and every head that has output columns pruned.

Descriptors, jobs and numerics, "Head mask": the columns of a pruned head
are neither computed nor written, and their B rows and parameter records
are not read; operand sequencer, "Keep list and head mask": with HM_N and
no kept head that has columns, the command completes OK and reads no B row,
no zero point and no parameter record.

SPAD_DBE, POISON and DESC run at log severity. Each case loads the operands
with the scratchpad's ECC injection armed (two bits of one word flipped as
the load writes it) and runs one INT8 MATMUL, M = ARRAY_ROWS,
N = 2*ARRAY_COLS, K = 16, KL_HEADS with HM_N, HEAD_N = ARRAY_COLS (heads 0
and 1 have columns):

1. HEAD_MASK 0x0000, a word of a B row of head 0 poisoned, INT8 output;
2. HEAD_MASK 0x0000, the second word (zero point, shift) of a record of
   head 0 poisoned, INT32 output;
3. HEAD_MASK 0xFFFC (only bits of heads without columns set), a word of a
   B row of head 0 poisoned;
4. HEAD_MASK 0x0000 with KL_TOKENS (COUNT = ARRAY_ROWS - 1), a word of a
   B row of head 0 poisoned.

Expected for each: completion record OK, no fault event (FLT_STATUS zero,
ECC_DBE_COUNT unchanged), the injection done (INJ_CTRL.arm clear), no
output byte written (the fill stays), the memory image equal to the
model's.
"""

import pyuvm

from env.nh_head_mask_test import NhHeadMaskTest

CONFIGS = ("smallcell", "macrocell")
SEED_HEADS_ALL_PRUNED = 0x4D30


@pyuvm.test()
class TestMatmulHeadsAllPruned(NhHeadMaskTest):
    """HM_N with every head pruned reads nothing and completes OK."""

    SEED = SEED_HEADS_ALL_PRUNED
    CYCLE_LIMIT = 300_000

    def b_word(self):
        """(kind, column, word) of a random word of a B row of head 0."""
        return ("b", int(self.rng.integers(0, self.cfg.array_cols)), int(self.rng.integers(0, 2)))

    async def body(self):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        n = 2 * cols
        await self.log_severities()
        await self.run_case(0xB1, "HEAD_MASK 0x0000, B row poisoned", rows, n, 16, 0x0000,
                            out_fmt="int8", inject=self.b_word())
        rec_col = int(self.rng.integers(0, cols))
        await self.run_case(0xB2, "HEAD_MASK 0x0000, record poisoned", rows, n, 16, 0x0000,
                            inject=("p", rec_col, 1))
        await self.run_case(0xB3, "HEAD_MASK 0xFFFC, B row poisoned", rows, n, 16, 0xFFFC,
                            out_fmt="int8", inject=self.b_word())
        await self.run_case(0xB4, "keep list with HEAD_MASK 0x0000, B row poisoned", rows, n,
                            16, 0x0000, count=rows - 1, inject=self.b_word())
