"""Table updates: IMP_ADD of FP32 vectors into overlapping token ranges and
the head scores, the same entries updated by back-to-back commands (each
update rounded in order), values that round, tie to even, flush to zero,
overflow to infinity, infinities of both signs (an invalid sum gives the
canonical NaN), NaN inputs and zero-exponent inputs; after each group the
image written by IMP_STORE is compared with the reference model's, whose
FP32 addition is checked against an exact evaluation in the model's own
tests."""

import numpy as np
import pyuvm

from sel_base_test import SelBaseTest

SEED_TOPK_TABLES = 0x7AB1


@pyuvm.test()
class TestTopkTables(SelBaseTest):
    """FP32 updates in order and the table image."""

    SEED = SEED_TOPK_TABLES
    READY_PROB = 0.6

    def special(self, n):
        vals = np.array([0x3F800000, 0x33800000, 0x33800001, 0x00000001, 0x80000003,
                         0x7F7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001,
                         0x80000000, 0x00800000, 0x80800000, 0xBF800000], np.uint32)
        return vals[self.rng.integers(0, vals.size, n)]

    async def body(self):
        p, rng = self.p, self.rng
        t = p.max_tokens
        await self.job_begin()
        await self.clear(t, p.max_heads)
        await self.store_and_compare("after IMP_CLEAR")
        for n in range(6):
            count = int(rng.integers(1, min(t, 96)))
            first = int(rng.integers(0, t - count + 1))
            kind = n % 3
            vals = (self.random_scores(count) if kind == 0 else self.special(count)
                    if kind == 1 else (rng.random(count) * 2.0 ** -120).astype(np.float32)
                    .view(np.uint32))
            await self.add_scores(vals, first)
            await self.add_scores(vals, first)  # the same entries again, right after
            await self.add_scores(self.special(p.max_heads), src="heads")
            await self.store_and_compare(f"update group {n}")

    async def store_and_compare(self, what):
        from model import nh_desc as D
        addr = self.img_addr
        desc = D.imp_store(self.job, addr)
        self.model_exec(desc)
        await self.expect_ok(desc, f"IMP_STORE {what}")
        got = self.spad.read_bytes(addr, self.img_bytes)
        exp = self.tables.image()
        bad = [i for i in range(len(exp)) if got[i] != exp[i]]
        self.expect(not bad, f"IMP_STORE {what}: {len(bad)} bytes differ from the model, "
                    f"first at {bad[:1]}")
