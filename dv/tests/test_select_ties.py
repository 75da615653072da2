"""SELECT with ties straddling the k-th score.

Score sets built so that the k-th largest value is shared by entries on
both sides of the cut: a few distinct values with many copies each, the
k-th value's run split by k; every score equal (k = 1, k in the middle);
two values; strictly sorted and reverse sorted scores (no ties, worst
orders for a pivot); equal scores with pruned entries mixed in (a second
select after a first one). The lower index must win every tie and exactly
k entries are kept. Each slot is checked against the rank rule computed
here and the memory image against the model.
"""

import numpy as np
import pyuvm

from env.nh_select_test import NhSelectTest, rank_select
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_SEL_TIES = 0x71E5


@pyuvm.test()
class TestSelectTies(NhSelectTest):
    """Ties at the k-th score resolved by the lower index."""

    SEED = SEED_SEL_TIES
    CYCLE_LIMIT = 400_000

    def cases(self):
        rng = self.rng
        t = self.cfg.max_tokens
        levels = np.array([0.25, 0.5, 0.75, 1.0], np.float32)
        few = levels[rng.integers(0, 4, t)]
        # k cutting the run of the second-largest value in its middle.
        above = int((few > 0.75).sum())
        run = int((few == 0.75).sum())
        k_mid = above + max(1, run // 2)
        equal = np.full(t, 0.5, np.float32)
        two = np.where(rng.random(t) < 0.3, 2.0, 1.0).astype(np.float32)
        sorted_up = (np.arange(t, dtype=np.float32) + 1.0) / t
        return [
            ("few values, k inside a run", few, k_mid, None),
            ("all equal, k = 1", equal, 1, None),
            ("all equal, k = T/2 + 1", equal, t // 2 + 1, None),
            ("two values, k one past the larger", two, int((two == 2.0).sum()) + 1, None),
            ("sorted ascending", sorted_up, t // 3, None),
            ("sorted descending", sorted_up[::-1].copy(), t // 3, None),
            ("equal with pruned entries", equal, t // 4, t // 2 + 3),
            ("few values, k = T - 1", few, t - 1, None),
        ]

    async def body(self):
        cases = self.cases()
        t = self.cfg.max_tokens
        for group in range(0, len(cases), 2):
            job = 0x40 + group
            body = []
            checks = []
            for n, (name, scores, k, first_k) in enumerate(cases[group:group + 2]):
                s0, s1 = 2 * n, 2 * n + 1
                spad = 0x1000 * n
                body += [D.imp_clear(job, t, 1, 0),
                         self.f32_in(job, n, scores, spad, fence=True),
                         D.imp_add(job, spad, 0, t, fence=True)]
                cand = [True] * t
                if first_k is not None:
                    body.append(D.select(job, s1, first_k))
                    cand_list = rank_select(scores.view(np.uint32), cand, first_k)
                    cand = [i in cand_list for i in range(t)]
                body.append(D.select(job, s0, k))
                desc, addr = self.slot_out(job, 2 + n, s0, fence=True)
                body.append(desc)
                checks.append((name, addr, rank_select(scores.view(np.uint32), cand, k), k))
            rec, state = await self.run_job(job, body)
            self.sb.expect(state != D.RING_ST_HALTED, f"job {job} halted its ring")
            for name, addr, kept, k in checks:
                self.expect_slot(addr, kept, 1, f"{name} (k={k})")
                self.logger.info(f"{name}: k={k}, kept {len(kept)}, last kept index "
                                 f"{kept[-1] if kept else None}")
            self.check_all(f"memory after job {job}")
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
