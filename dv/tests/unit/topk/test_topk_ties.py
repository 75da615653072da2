"""Adversarial score sets: ties straddling the k-th score (a few distinct
values, the k-th value's run cut by k), every score equal, two values,
sorted and reverse sorted scores, and the midpoint-fallback regime (many
ties just below the k-th); the lower index must win every tie and
exactly k entries are kept."""

import numpy as np
import pyuvm

from sel_base_test import SelBaseTest

SEED_TOPK_TIES = 0x71E2


@pyuvm.test()
class TestTopkTies(SelBaseTest):
    """Ties and ordered inputs."""

    SEED = SEED_TOPK_TIES
    READY_PROB = 0.8
    NEED_COVER = ("ties_straddle", "all_equal", "two_values", "sorted", "reverse_sorted")

    async def one(self, name, bits, k):
        t = self.p.max_tokens
        await self.job_begin()
        await self.clear(t, 1)
        await self.add_scores(bits)
        cycles = await self.select(k, what=name)
        self.logger.info(f"{name}: k={k}, {cycles} cycles")

    async def body(self):
        t = self.p.max_tokens
        rng = self.rng
        few = self.random_scores(t, "few")
        vals = np.sort(few)[::-1]
        for k in (int(np.sum(few > vals[t // 3])) + 1, t // 3, t // 2 + 1):
            await self.one("few values", few, k)
        equal = np.full(t, 0x3F000000, np.uint32)
        for k in (1, 2, t // 2, t - 1):
            await self.one("all equal", equal, k)
        two = np.where(rng.random(t) < 0.25, 0x40000000, 0x3F800000).astype(np.uint32)
        await self.one("two values", two, int(np.sum(two == 0x40000000)) + 3)
        up = (np.arange(t, dtype=np.float32) + 1).view(np.uint32).copy()
        await self.one("sorted", up, t // 4)
        await self.one("reverse sorted", up[::-1].copy(), t // 4)
        below = np.where(np.arange(t) < t // 8, 0x40000000, 0x3F800000).astype(np.uint32)
        rng.shuffle(below)
        await self.one("ties just below the k-th", below, t // 8 + 1)
        near = (0x3F800000 + rng.integers(0, 3, t)).astype(np.uint32)
        await self.one("three adjacent bit patterns", near, t // 2)
