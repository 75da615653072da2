"""Edge cases of the selection: k = 1, k = the candidate count, k above
it and 65535, candidates pruned by earlier selects mixed in, selects
during warm-up (L < W from a loaded image: every candidate kept, no
not-pruned bit cleared) and at L = W, head selects and the HEAD_MASK of a
later token select, a loaded image with negative scores, +inf and the
canonical NaN (which rank above every non-negative score), and IMP_STORE
of the tables after the selects against the reference model's image."""

import numpy as np
import pyuvm

from sel_base_test import SelBaseTest

SEED_TOPK_EDGES = 0x7ED6


@pyuvm.test()
class TestTopkEdges(SelBaseTest):
    """k at its bounds, pruned candidates, warm-up, special scores."""

    SEED = SEED_TOPK_EDGES
    READY_PROB = 0.5
    NEED_COVER = ("k_one", "k_eq_c", "k_above_c", "pruned_mixed", "warmup")

    async def body(self):
        p, rng = self.p, self.rng
        t, h = p.max_tokens - 3, p.max_heads
        await self.job_begin()
        await self.clear(t, h)
        await self.add_scores(self.random_scores(t))
        await self.add_scores(self.random_scores(h), src="heads")
        await self.select(t, what="k = T")
        await self.select(t + 7, what="k above T")
        await self.select(t // 2, what="k = T/2")
        await self.select(t // 2, what="k = c after pruning")
        await self.select(t // 4, what="pruned mixed in")
        await self.select(1, what="k = 1")
        await self.select(65535, what="k = 65535")
        await self.select(max(1, h // 2), src="heads", slot=1, what="heads")
        await self.select(1, slot=2, what="token select after a head select")
        await self.store_and_compare("after the selects")

        for layers in (0, 1, 2):
            await self.job_begin()
            tok = self.random_scores(p.max_tokens)
            special = rng.choice(t, 4, replace=False)
            tok[special] = [0xBF800000, 0x7F800000, 0x7FC00000, 0x80000001]
            tok_np = rng.random(p.max_tokens) < 0.8
            head_np = np.ones(p.max_heads, bool)
            image = self.image(t, h, 2, layers, tok_np, head_np, tok, self.random_scores(h))
            await self.load_image(image)
            await self.select(t // 3, what=f"loaded image, L = {layers}, W = 2")
            await self.select(5, slot=3, what=f"second select, L = {layers}")
            await self.store_and_compare(f"loaded image, L = {layers}")

    async def store_and_compare(self, what):
        from model import nh_desc as D
        addr = self.img_addr
        self.spad.write_bytes(addr, bytes(self.img_bytes))
        desc = D.imp_store(self.job, addr)
        self.model_exec(desc)
        await self.expect_ok(desc, f"IMP_STORE {what}")
        got = self.spad.read_bytes(addr, self.img_bytes)
        exp = self.tables.image()
        first = next((i for i in range(len(exp)) if got[i] != exp[i]), None)
        self.expect(got == exp, f"IMP_STORE {what}: image differs from the model's at byte "
                    f"{first}")
