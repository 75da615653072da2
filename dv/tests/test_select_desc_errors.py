"""Descriptor errors of the SELECT-class commands.

DESC runs at log severity, so every job retires: each job holds one
illegal SELECT-class descriptor between the legal commands of a small
copy job, and its completion record carries DESC_ERR while the copy still
lands. Cases: SELECT, IMP_ADD and IMP_STORE before any IMP_CLEAR of the job
(the previous job's clear does not count: JOB_BEGIN marks the tables not
cleared), SELECT with K = 0, without KL_EN, with KL_TOKENS, IMP_CLEAR with
T = 0, T above MAX_TOKENS, H = 0 and H above MAX_HEADS, IMP_ADD past the end
of the table and at an unaligned address, IMP_LOAD of an image with T = 0
(the tables stay not cleared: the SELECT after it fails too), a reserved
body bit. Checks: records, memory image and fault counters against the
model (the SELECT engine's DESC info is not fixed by the specification, so
the first-error info is not compared).
"""

import pyuvm

from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_SEL_DESC = 0xDE5C


@pyuvm.test()
class TestSelectDescErrors(NhSelectTest):
    """Illegal SELECT-class descriptors: DESC_ERR, the job goes on."""

    SEED = SEED_SEL_DESC
    CYCLE_LIMIT = 400_000

    def cases(self, job):
        cfg = self.cfg
        clear = D.imp_clear(job, 8, 1)
        sel_w = D.words_of(D.select(job, 0, 1))
        return [
            ("SELECT before IMP_CLEAR", [D.select(job, 0, 1)]),
            ("IMP_ADD before IMP_CLEAR", [D.imp_add(job, 0, 0, 1)]),
            ("IMP_STORE before IMP_CLEAR", [D.imp_store(job, self.img_addr)]),
            ("SELECT K = 0", [clear, D.select(job, 0, 0)]),
            ("SELECT without KL_EN", [clear, D.select(job, None, 1)]),
            ("SELECT with KL_TOKENS", [clear, D.select(job, 0, 1, kl_tokens=True)]),
            ("IMP_CLEAR T = 0", [D.imp_clear(job, 0, 1)]),
            ("IMP_CLEAR T above MAX_TOKENS", [D.imp_clear(job, cfg.max_tokens + 1, 1)]),
            ("IMP_CLEAR H = 0", [D.imp_clear(job, 8, 0)]),
            ("IMP_CLEAR H above MAX_HEADS", [D.imp_clear(job, 8, cfg.max_heads + 1)]),
            ("IMP_ADD past the table", [clear, D.imp_add(job, 0, cfg.max_tokens - 3, 4)]),
            ("IMP_ADD unaligned", [clear, D.imp_add(job, 2, 0, 1)]),
            ("IMP_LOAD of T = 0", [self.bytes_in(job, 2, bytes(self.image_bytes), self.img_addr,
                                                 fence=True),
                                   D.imp_load(job, self.img_addr, fence=True),
                                   D.select(job, 0, 1)]),
            ("SELECT reserved bit", [clear, D.raw(sel_w[:2] + [sel_w[2] | (1 << 24)])]),
        ]

    async def body(self):
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        # A job that clears the tables, so that the next job starts from
        # tables that were cleared by an earlier job.
        await self.run_job(0x6F, [D.imp_clear(0x6F, 8, 1)])
        before = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        names = [name for name, _ in self.cases(0)]
        for n, name in enumerate(names):
            job = 0x70 + n
            bad = self.cases(job)[n][1]
            copy, _, _ = self.copy_job(job, 2 * self.cfg.beat_bytes)
            rec = self.builder.records[-1][0]
            descs = copy[:1] + bad + copy[1:]
            await self.submit(0, descs)
            _, state = await self.wait_ring(0)
            await self.wait_quiet(16)
            self.sb.expect(state != D.RING_ST_HALTED, f"{name}: the job halted ring 0")
            self.model.run()
            self.check_record(rec, job, D.ST_DESC_ERR)
            self.logger.info(f"{name}: record status checked")
        after = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        expected = self.model.faults.counts[D.FLT_DESC]
        self.sb.expect(after == expected, f"FLT_COUNT of DESC {after} (before the cases "
                       f"{before}), the model counts {expected}")
        self.check_all("memory after the descriptor errors")
