"""Software abort during a probability-mass SELECT (MASS set).

A first job writes known lists into keep-list slots 0..3. A second job
clears the tables, adds random scores and runs four MASS SELECTs into the
four slots (the first two with a cap below n*, so that the quick-select
runs after the histogram; the last two keeping n* under a cap of 65535);
software sets CTRL.abort as soon as the first SELECT is issued to the
SELECT engine. The same is done seven more times with the CTRL.abort
write 40 to 1,100 cycles after that issue, so that the abort falls in
the different passes of a mass select. Checks: the first SELECT was in flight
(issued, not completed) when abort_req rose; no scratchpad write by the
selector, the DMA or the vector unit after abort_req (plus the grace of
the memory check) until the engines are idle; STATUS idle; ring 0 halted,
no completion record, the fault record matches the model (SW_ABORT, the
job's id). After RING_CTRL.restart a job copies the slots out: each holds
either its old list or the complete list of its select (the model's rule
applied in order), never a mix, and at least one still holds its old
list. A later job clears the tables, runs a MASS select and a top-k
select and matches the model.
"""

import numpy as np
import pyuvm

from env.nh_select_abort_test import NhSelectAbortTest
from env.nh_select_test import rank_select
from model import nh_desc as D
from model import nh_imp_model

CONFIGS = ("smallcell",)
SEED_SEL_MASS_ABORT = 0xAB55
P_ONE = 0x10000
# Cycles from the first SELECT's issue to the CTRL.abort write of the later
# aborts.
DELAYS = (40, 120, 230, 330, 450, 700, 1100)


@pyuvm.test()
class TestSelectMassAbort(NhSelectAbortTest):
    """CTRL.abort while a MASS select runs."""

    SEED = SEED_SEL_MASS_ABORT
    CYCLE_LIMIT = 500_000

    def selects(self, t):
        """(K, P) of the four selects of the aborted job."""
        return [(t // 3, 60000), (t // 5, P_ONE), (65535, 40000), (65535, 20000)]

    async def aborted_job(self, job, scores, delay, old):
        cfg = self.cfg
        t = cfg.max_tokens
        sel = self.selects(t)
        body = [D.imp_clear(job, t, 1, 0), self.f32_in(job, 0, scores, 0x000), D.fence(job),
                D.imp_add(job, 0x000, 0, t)]
        body += [D.select_mass(job, s, k, p) for s, (k, p) in enumerate(sel)]

        def in_flight(issued, done_before, rise):
            if delay == 0:
                return (bool(issued) and issued[0] < rise and len(done_before) == 0,
                        f"the first SELECT was not in flight at the abort (issued {issued}, "
                        f"completed before it {done_before}, abort_req at {rise})")
            return (bool(issued) and issued[0] < rise and len(done_before) < len(sel),
                    f"job {job}: no SELECT in flight at the abort (issued {issued}, "
                    f"completed before it {done_before}, abort_req at {rise})")

        await self.aborted_selects(job, body, delay, in_flight, tag=f"job {job}: ",
                                   of_job=f" of job {job}")
        await self.clear_faults()
        await self.restart_ring(0)

        # The slots: each old or complete.
        addrs = await self.slots_out(job + 1)
        bits = scores.view(np.uint32)
        cand = np.ones(t, bool)
        kept = []
        for s in range(4):
            k, p = sel[s]
            new = nh_imp_model.mass_select(bits, cand, k, p).tolist()
            if s == 0:
                self.logger.info(f"job {job}: the first select keeps {len(new)} of {t} (K={k}, "
                                 f"P={p}, n*={nh_imp_model.mass_trace(bits, cand, k, p).n_star})")
            cand = np.zeros(t, bool)
            cand[new] = True
            kept.append(new)
        self.check_slots(addrs, old, kept, tag=f"job {job}: ", keeps=True)

    async def body(self):
        cfg, rng = self.cfg, self.rng
        t = cfg.max_tokens
        old = self.old_lists()
        await self.set_up_slots(0xE0, old)
        self.check_all("memory after the slot set-up")
        scores = rng.random(t).astype(np.float32)
        await self.aborted_job(0xE1, scores, 0, old)

        # Later aborts: the slots are set up again each time, the abort comes
        # a given number of cycles after the first SELECT's issue, so that it
        # falls in the maximum pass, the histogram pass, the scans, the
        # final pass and the quick-select of the capped selects.
        for n, delay in enumerate(DELAYS):
            job = 0xC0 + 3 * n
            await self.set_up_slots(job, old)
            vec = (rng.exponential(1.0, t) ** 2 if n % 2 else rng.random(t)).astype(np.float32)
            await self.aborted_job(job + 1, vec, delay, old)

        # A clean job after the aborts.
        job = 0xE6
        k, p = t // 4, 50000
        body = [D.imp_clear(job, t, 1, 0), self.f32_in(job, 0, scores, 0x000), D.fence(job),
                D.imp_add(job, 0x000, 0, t), D.select_mass(job, 0, k, p),
                D.select(job, 1, k // 2)]
        d0, a0 = self.slot_out(job, 1, 0, fence=True)
        d1, a1 = self.slot_out(job, 2, 1, fence=True)
        rec, state = await self.run_job(job, body + [d0, d1])
        self.sb.expect(state != D.RING_ST_HALTED, "the job after the aborts halted its ring")
        kept = nh_imp_model.mass_select(scores.view(np.uint32), np.ones(t, bool), k, p).tolist()
        self.expect_slot(a0, kept, 1, "MASS select after the aborts")
        cand = np.zeros(t, bool)
        cand[kept] = True
        self.expect_slot(a1, rank_select(scores.view(np.uint32), cand, k // 2), 1,
                         "top-k select after the aborts")
        self.check_all("memory after the aborts")
