"""MATMUL with HM_N whose HEAD_MASK keeps a head without output columns
after a pruned head.

Operand sequencer, "Keep list and head mask": with HM_N only heads ``h``
with ``h*HEAD_N < N`` take part; a HEAD_MASK bit of a head without output
columns is ignored by every decision (tile loop, last-block flag,
zero-point lane, parameter reads, written-column mask). Columns of kept
heads are computed and written, columns of pruned heads are neither
computed nor written, and their B rows and records are not read. A head
SELECT writes the not-pruned bits of all the job's heads, so such bits are
ordinary in a pruned job.

Cases (keep-list slot 3, HEAD_N = ARRAY_COLS, one job each):

1. HEAD_MASK 0x0005 (head 0 kept, head 1 pruned, bit 2 for a head without
   columns), M = ARRAY_ROWS, N = 2*ARRAY_COLS, K = 16, KL_HEADS with HM_N,
   the slot's COUNT 4 (not taken: no KL_TOKENS), INT8 output;
2. the same with INT32 output, with a double-bit injection on a word of a
   B row of the pruned head 1 (its B rows are not read, so no SPAD_DBE and
   no POISON);
3. KL_TOKENS as well: M = 2*ARRAY_ROWS + 1, COUNT = ARRAY_ROWS + 2,
   N = 3*ARRAY_COLS, HEAD_MASK 0x8009 (head 0 kept, heads 1 and 2 pruned,
   bits 3 and 15 for heads without columns), a word of a B row of head 2
   poisoned;
4. HM_K as well (HEAD_K = 8, K = 32): HEAD_MASK 0x0005 over N = 2*HEAD_N
   keeps the K ranges of heads 0 and 2 and leaves out those of 1 and 3; the
   second word (zero point) of a record of the pruned head 1 poisoned;
5. HM_K alone, K = 32 in four ranges, HEAD_MASK 0x0013 (ranges 2 and 3
   pruned, bit 4 for a head without K terms), N = ARRAY_COLS + 1.

Each case's record must say OK, INT32 (INT8) results of the computed rows
and kept columns must equal an independent NumPy evaluation (and the INT8
requantization formula), every other output byte must keep its fill, and
the memory image must equal the model's; FLT_STATUS stays zero. A command
that never completes leaves the test waiting for its ring and the cycle
watchdog fails it.
"""

import pyuvm

from env.nh_head_mask_test import NhHeadMaskTest

CONFIGS = ("smallcell", "macrocell")
SEED_HEAD_MASK_TAIL = 0x4D28


@pyuvm.test()
class TestMatmulHeadMaskTail(NhHeadMaskTest):
    """HM_N with a kept head without columns after a pruned head."""

    SEED = SEED_HEAD_MASK_TAIL
    CYCLE_LIMIT = 300_000

    async def body(self):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        await self.log_severities()
        await self.run_case(0xA1, "HEAD_MASK 0x0005, INT8 output", rows, 2 * cols, 16, 0x0005,
                            slot_count=4, out_fmt="int8")
        col = cols + int(self.rng.integers(0, cols))
        await self.run_case(0xA2, "HEAD_MASK 0x0005, INT32 output", rows, 2 * cols, 16, 0x0005,
                            slot_count=4, inject=("b", col, int(self.rng.integers(0, 2))))
        col = 2 * cols + int(self.rng.integers(0, cols))
        await self.run_case(0xA3, "keep list with HEAD_MASK 0x8009", 2 * rows + 1, 3 * cols, 16,
                            0x8009, count=rows + 2, inject=("b", col, 1))
        col = cols + int(self.rng.integers(0, cols))
        await self.run_case(0xA4, "HM_N and HM_K with HEAD_MASK 0x0005", rows, 2 * cols, 32,
                            0x0005, hm_k=True, inject=("p", col, 1))
        await self.run_case(0xA5, "HM_K with HEAD_MASK 0x0013", rows, cols + 1, 32, 0x0013,
                            hm_n=False, hm_k=True)
