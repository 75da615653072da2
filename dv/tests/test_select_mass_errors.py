"""Descriptor errors of the probability-mass SELECT (MASS set).

DESC runs at log severity, so every job retires: each job clears the
tables, adds a score vector, holds one illegal SELECT between the legal
commands of a small copy job, and then a legal MASS select whose slot is
copied to memory. Cases: P = 0, P = 65,537, P field all ones, ``w3`` bit 17
and bit 31 set beside a legal P, ``w3`` nonzero with MASS clear, ``w2`` bit
18 set, K = 0, KL_EN clear, KL_HEADS set, words 4 and 15 nonzero, and a
MASS select before the job's IMP_CLEAR. Checks: each job's completion
record carries DESC_ERR (the model's status), the slot of the bad SELECT
keeps its earlier content and the legal select after it writes the model's
list (the memory image against the model), the DESC fault count against
the model's, and a last job with no error completes OK. The SELECT
engine's DESC info is not compared (the model leaves it open).
"""

import numpy as np
import pyuvm

from env.nh_select_test import NhSelectTest
from model import nh_desc as D
from model import nh_imp_model

CONFIGS = ("smallcell",)
SEED_SEL_MASS_ERR = 0xE55A
P_ONE = 0x10000
# Score vector in the scratchpad, clear of the copy job's bytes (first
# 512 + 2 beats).
VEC = 0x1000


@pyuvm.test()
class TestSelectMassErrors(NhSelectTest):
    """Illegal MASS descriptors: DESC_ERR, the next command still runs."""

    SEED = SEED_SEL_MASS_ERR
    CYCLE_LIMIT = 600_000

    def cases(self, job):
        good = D.words_of(D.select_mass(job, 0, 5, 30000))

        def w(**repl):
            words = list(good)
            for idx, value in repl.items():
                words[int(idx[1:])] = value
            return D.raw(words)

        return [
            ("P = 0", w(w3=0)),
            ("P = 65537", D.select_mass(job, 0, 5, P_ONE + 1)),
            ("P all ones", D.select_mass(job, 0, 5, 0x1FFFF)),
            ("w3 bit 17", w(w3=30000 | (1 << 17))),
            ("w3 bit 31", w(w3=30000 | (1 << 31))),
            ("w3 nonzero, MASS clear", D.select(job, 0, 5, p=30000)),
            ("w2 bit 18", w(w2=good[2] | (1 << 18))),
            ("K = 0", D.select_mass(job, 0, 0, 30000)),
            ("KL_EN clear", D.select_mass(job, None, 5, 30000)),
            ("KL_HEADS set", D.select_mass(job, 0, 5, 30000, kl_heads=True)),
            ("w4 nonzero", w(w4=0x1)),
            ("w15 nonzero", w(w15=0x80000000)),
        ]

    async def body(self):
        cfg, rng = self.cfg, self.rng
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        t = cfg.max_tokens
        # Slot 0 holds a list of its own, which no failing SELECT may touch.
        old = sorted(int(i) for i in rng.choice(t, 9, replace=False))
        await self.run_job(0x5F, [self.bytes_in(0x5F, 0, D.keep_slot(old, 0x3),
                                                self.slot_addr(0))])
        before = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        names = [name for name, _ in self.cases(0)] + ["MASS select before IMP_CLEAR"]
        scores = rng.exponential(1.0, t).astype(np.float32)
        for n, name in enumerate(names):
            job = 0x60 + n
            p = int(rng.integers(1, P_ONE + 1))
            k = int(rng.integers(1, t + 1))
            load = [D.imp_clear(job, t, 1, 0), self.f32_in(job, 0, scores, VEC, fence=True),
                    D.imp_add(job, VEC, 0, t, fence=True)]
            if n < len(names) - 1:
                bad = load + [self.cases(job)[n][1]]
            else:
                bad = [D.select_mass(job, 0, 5, 30000)] + load
            copy, _, _ = self.copy_job(job, 2 * cfg.beat_bytes)
            rec = self.builder.records[-1][0]
            d0, a0 = self.slot_out(job, 1, 0, fence=True)
            d1, a1 = self.slot_out(job, 2, 1, fence=True)
            after_bad = [D.select_mass(job, 1, k, p), d0, d1]
            descs = copy[:1] + bad + after_bad + copy[1:]
            await self.submit(0, descs)
            _, state = await self.wait_ring(0)
            await self.wait_quiet(16)
            self.sb.expect(state != D.RING_ST_HALTED, f"{name}: the job halted ring 0")
            self.model.run()
            status = next((r.status for r in self.model.records if r.addr == rec), None)
            self.sb.expect(status == D.ST_DESC_ERR, f"{name}: the model's record status "
                           f"{status}, not DESC_ERR")
            self.check_record(rec, job, status)
            self.expect_slot(a0, old, 0x3, f"{name}: slot 0 after the failing SELECT")
            kept = nh_imp_model.mass_select(scores.view(np.uint32), np.ones(t, bool), k, p)
            self.expect_slot(a1, kept.tolist(), 1, f"{name}: the MASS select after it "
                             f"(K={k}, P={p})")
            self.logger.info(f"{name}: record DESC_ERR, slot 0 kept, next select checked")
        after = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        expected = self.model.faults.counts[D.FLT_DESC]
        self.sb.expect(after == expected and after - before == len(names),
                       f"FLT_COUNT of DESC {after} (before the cases {before}), the model "
                       f"counts {expected}, {len(names)} cases")
        job = 0x7F
        body = [D.imp_clear(job, t, 1, 0), self.f32_in(job, 0, scores, VEC, fence=True),
                D.imp_add(job, VEC, 0, t, fence=True), D.select_mass(job, 2, t, P_ONE // 2)]
        d2, a2 = self.slot_out(job, 1, 2, fence=True)
        rec, state = await self.run_job(job, body + [d2])
        self.model.run()
        status = next((r.status for r in self.model.records if r.addr == rec), None)
        self.sb.expect(status == D.ST_OK, f"clean job: the model's record status {status}")
        self.check_record(rec, job, status)
        kept = nh_imp_model.mass_select(scores.view(np.uint32), np.ones(t, bool), t, P_ONE // 2)
        self.expect_slot(a2, kept.tolist(), 1, "clean MASS select job")
        self.check_all("memory after the MASS descriptor errors")
