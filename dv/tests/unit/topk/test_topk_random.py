"""Random selects: uniform values and uniform bit patterns, random T, k
and back-pressure, token and head selects, repeated selects among the
kept entries; every keep list, HEAD_MASK and the untouched bytes past the
list against the independent rule."""

import pyuvm

from sel_base_test import SelBaseTest

SEED_TOPK_RANDOM = 0x70C1
ROUNDS = 10


@pyuvm.test()
class TestTopkRandom(SelBaseTest):
    """Random score sets and k."""

    SEED = SEED_TOPK_RANDOM
    READY_PROB = 0.6
    NEED_COVER = ("pruned_mixed",)

    async def body(self):
        p, rng = self.p, self.rng
        for n in range(ROUNDS):
            await self.job_begin()
            t = int(rng.integers(2, p.max_tokens + 1))
            h = int(rng.integers(1, p.max_heads + 1))
            await self.clear(t, h)
            await self.add_scores(self.random_scores(t, "bits" if n % 3 == 2 else "uniform"))
            await self.add_scores(self.random_scores(h), src="heads")
            k = int(rng.integers(1, t + 1))
            cycles = await self.select(k, slot=n % 4, what=f"round {n} tokens")
            await self.select(int(rng.integers(1, h + 1)), slot=(n + 1) % 4, src="heads",
                              what=f"round {n} heads")
            await self.select(max(1, k // 2), slot=(n + 2) % 4, what=f"round {n} again")
            self.logger.info(f"round {n}: T={t} k={k}: {cycles} cycles")
