"""Software abort during a select.

A first job writes known lists into keep-list slots 0..3. A second job
clears the tables, adds random scores and runs four SELECTs into the four
slots; software sets CTRL.abort as soon as the first SELECT is issued to
the selector. Checks: the first SELECT was in flight (issued, not
completed) when abort_req rose; no scratchpad write by the selector, the
DMA or the vector unit after abort_req (plus the grace of the memory
check) until the engines are idle; ring 0 halted, no completion record,
the fault record matches the model (SW_ABORT, the job's id). After
RING_CTRL.restart a third job copies the slots out: each holds either its
old list or the complete list of its select (computed here), never a mix,
and at least one still holds its old list. A fourth job clears the tables
and selects again, and matches the model.
"""

import numpy as np
import pyuvm

from env.nh_select_abort_test import NhSelectAbortTest
from env.nh_select_test import rank_select
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_SEL_ABORT = 0xAB5E


@pyuvm.test()
class TestSelectAbort(NhSelectAbortTest):
    """CTRL.abort while the selector works."""

    SEED = SEED_SEL_ABORT
    CYCLE_LIMIT = 300_000

    @staticmethod
    def first_in_flight(issued, done_before, rise):
        return (bool(issued) and issued[0] < rise and len(done_before) == 0,
                f"the first SELECT was not in flight at the abort (issued {issued}, "
                f"completed before it {done_before}, abort_req at {rise})")

    async def body(self):
        cfg, rng = self.cfg, self.rng
        t = cfg.max_tokens
        old = self.old_lists()
        await self.set_up_slots(0xF0, old)
        self.check_all("memory after the slot set-up")

        job = 0xF1
        scores = rng.random(t).astype(np.float32)
        ks = [t // 2, t // 3, t // 5, 7]
        body = [D.imp_clear(job, t, 1, 0), self.f32_in(job, 0, scores, 0x000), D.fence(job),
                D.imp_add(job, 0x000, 0, t)]
        body += [D.select(job, s, ks[s]) for s in range(4)]
        await self.aborted_selects(job, body, 0, self.first_in_flight)

        await self.clear_faults()
        await self.restart_ring(0)
        addrs = await self.slots_out(0xF2)
        cand = [True] * t
        kept = []
        for s in range(4):
            new = rank_select(scores.view(np.uint32), cand, ks[s])
            cand = [i in new for i in range(t)]
            kept.append(new)
        self.check_slots(addrs, old, kept)

        job = 0xF3
        body = [D.imp_clear(job, t, 1, 0), self.f32_in(job, 0, scores, 0x000), D.fence(job),
                D.imp_add(job, 0x000, 0, t), D.select(job, 0, ks[0])]
        d0, a0 = self.slot_out(job, 1, 0, fence=True)
        await self.run_job(job, body + [d0])
        self.expect_slot(a0, kept[0], 1, "select after the restart")
        self.check_all("memory after the restart")
