"""Descriptor errors: illegal fields, unknown opcodes, engines not present.

Part one sets the DESC fault to log severity, so each job runs on: every
job has one bad descriptor followed by a valid copy, and its completion
record carries the first nonzero status (DESC_ERR or NO_ENGINE), checked
against the model with the DESC fault count. ATTN follows the
configuration: without the attention sequencer one ATTN completes with
NO_ENGINE; with it, ATTN descriptors with one error each of the attention
sequencer page, "Descriptor" (H 0 or above MAX_HEADS, D 48, T 0, NQ 0,
CAUSAL without MANY, K_CHAN equal to V_CHAN, a reserved OUT_FMT, NIBBLE
with K_LO zero, word 15 nonzero, WORK misaligned, Q outside the
scratchpad, and after its parameter record was brought in, a work area
that fits only without the eight bytes after each K buffer row) complete
with DESC_ERR. For each ATTN job the fault record is taken on its own
(cleared before the job) and checked against the model's, and its DESC
event's ``flt_info[7:0]`` is the ATTN opcode. Part two restores the default
severity: a bad descriptor aborts its job (ring halted, no record); a
descriptor outside a job is a fault while no job runs, with the ring state
and fault record the model gives.
"""

import pyuvm

from env.nh_base_test import NhBaseTest, ring_reg
from model import nh_attn_model as am
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_DESC = 0xDE5C


@pyuvm.test()
class TestDescErrors(NhBaseTest):
    """Descriptor errors with log and abort severities."""

    SEED = SEED_DESC
    CYCLE_LIMIT = 300_000
    RING_SIZES = (16, 16)

    def bad_descriptors(self, job):
        """(name, descriptor) pairs, each illegal per the descriptor formats."""
        mm = dict(a=0, b=256, c=512, p=768, m=4, n=4, k=8, a_stride=8, b_stride=8, c_stride=8)
        cv = dict(a=0, b=1024, c=2048, p=3072, n=4, cin=8, batch=1, oh=2, ow=2, kh=1, kw=1,
                  a_stride=16, b_stride=8, c_stride=8, img_stride=32, c_pitch=8)
        dma_ok = dict(chan=0, dir="rd", mem=self.builder.DATA_BASE, spad=0, row_bytes=8)
        return [
            ("unknown opcode", D.opcode_only(0x7F, job)),
            ("DMA gather bit", D.dma(job, gather=True, **dma_ok)),
            ("DMA zero row bytes", D.raw(D.words_of(D.dma(job, **dma_ok))[:6] + [0])),
            ("MATMUL unaligned A", D.matmul(job, **dict(mm, a=4))),
            ("CONV zero stride", D.conv(job, **cv, sh=0)),
            # IN_FMT 5 is reserved; INT4 (2) and FP8 (3, 4) are legal formats.
            ("MATMUL reserved input format", D.matmul(job, in_fmt=D.FMT_FP8E5M2 + 1, **mm)),
            ("SELECT not present", D.opcode_only(D.OP_SELECT, job)),
            ("wrong job id", D.dma((job + 1) & 0xFF, **dma_ok)),
            ("JOB_BEGIN inside a job", D.job_begin(job)),
            ("VEC with zero rows", D.opcode_only(D.OP_VEC, job)),
        ] + self.attn_descriptors(job)

    def attn_present(self):
        """Whether the configuration under test has the attention sequencer,
        as the model's configuration says (the top level's ATTN_PRESENT
        and the model's ``attn_engine`` go together)."""
        return bool(self.model.cfg.attn_engine)

    def attn_descriptors(self, job):
        """Without the attention sequencer, an ATTN (NO_ENGINE); with it,
        ATTN descriptors each with one error of the attention sequencer
        page, "Descriptor" (found before any sub-command)."""
        if not self.attn_present():
            return [("ATTN not present", D.opcode_only(D.OP_ATTN, job))]
        cfg = self.cfg
        spad = cfg.spad_bytes

        def attn(**kw):
            return self.attn_legal(job, **kw)

        def with_word(desc, word, value):
            w = D.words_of(desc)
            w[word] = value
            return D.raw(w)

        return [
            ("ATTN H 0", attn(h=0)),
            ("ATTN H above MAX_HEADS", attn(h=cfg.max_heads + 1)),
            ("ATTN D 48", attn(dim=48)),
            ("ATTN T 0", attn(t=0)),
            ("ATTN NQ 0", attn(nq=0)),
            ("ATTN CAUSAL without MANY", attn(causal=True)),
            ("ATTN K_CHAN equal to V_CHAN", attn(k_chan=3, v_chan=3)),
            ("ATTN reserved OUT_FMT 1", attn(out_fmt=1)),
            ("ATTN reserved OUT_FMT 3", attn(out_fmt=3)),
            ("ATTN NIBBLE with K_LO zero", attn(nibble=True, k_lo=0)),
            ("ATTN word 15 nonzero", with_word(attn(), 15, 1)),
            ("ATTN WORK not 64-byte aligned", attn(work=0x408)),
            ("ATTN Q outside the scratchpad", attn(q=spad - 8)),
        ]

    def attn_legal(self, job, **kw):
        """A legal single-query ATTN over two heads of 16 with its operands
        in the lower scratchpad, with the fields ``kw`` changed (no operand
        is read: every case fails its checks first)."""
        ok = dict(h=2, dim=16, t=8, q=0x100, o=0x200, o_stride=32, k=self.builder.DATA_BASE,
                  v=self.builder.DATA_BASE + 0x1000, work=0x400, param=0x300)
        return D.attn(job, **dict(ok, **kw))

    def expect_attn_desc(self, got, job, name):
        self.sb.expect(got["valid"] == 1 and got["src"] == D.FLT_DESC and got["job"] == job
                       and got["info"] & 0xFF == D.OP_ATTN,
                       f"'{name}': first-error capture {got}, a DESC event of job {job:#x} "
                       "with the ATTN opcode in flt_info[7:0]")

    async def attn_work_area_job(self, job):
        """An ATTN whose work area would fit without the eight bytes after
        each K buffer row (``2*RC*EK``) but not with them (``2*RC*KS``, ``KS
        = EK + 8``): the bound is checked once the parameter record is read,
        so the record is brought in first. Returns (name, job, record)."""
        name = "ATTN work area outside by the K row padding"
        spad = self.cfg.spad_bytes
        words = D.words_of(self.attn_legal(job))
        f = am.decode(words)
        size = am.work_bytes(f, self.model.cfg, f["t"])
        short = size - 2 * am.fetch_rows(self.model.cfg) * am.K_ROW_PAD
        words[D.ATTN_WORK_WORD] = (spad - short) // 64 * 64
        par = D.attn_params(0.125, 2.0, 0.01)
        src = self.builder.put(par, offset=int(self.rng.integers(0, 8)))
        body = [D.dma(job, 0, "rd", src, words[D.ATTN_PARAM_WORD], len(par)), D.fence(job),
                D.raw(words)]
        descs, rec = self.builder.job(job, body)
        await self.clear_faults()
        await self.submit(0, descs)
        self.logger.info(f"job {job:#x}: {name}")
        await self.wait_ring(0)
        await self.wait_quiet(16)
        self.check_memory(f"memory after the job with '{name}'")
        got = await self.check_fault_record(f"fault record of the job with '{name}'")
        self.expect_attn_desc(got, job, name)
        exp = next((r.status for r in self.model.records if r.addr == rec), None)
        self.sb.expect(exp == D.ST_DESC_ERR, f"'{name}': model status {exp}, the test expects "
                       "DESC_ERR")
        return name, job, rec

    async def body(self):
        # Part one: DESC at log severity.
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        jobs = []
        for i, (name, bad) in enumerate(self.bad_descriptors(0)):
            job = 0x40 + i
            bad = self.bad_descriptors(job)[i][1]
            copy, _, _ = self.copy_job(job, 2 * self.cfg.beat_bytes)
            descs = copy[:1] + [bad] + copy[1:]
            rec = self.builder.records[-1][0]
            attn_case = name.startswith("ATTN")
            if attn_case:
                # The fault record of this job alone.
                await self.clear_faults()
            await self.submit(0, descs)
            self.logger.info(f"job {job:#x}: {name}")
            await self.wait_ring(0)
            await self.wait_quiet(16)
            self.check_memory(f"memory after the job with '{name}'")
            jobs.append((name, job, rec))
            if attn_case:
                got = await self.check_fault_record(f"fault record of the job with '{name}'")
            if attn_case and self.attn_present():
                self.expect_attn_desc(got, job, name)
        if self.attn_present():
            jobs.append(await self.attn_work_area_job(0x40 + len(jobs)))
        await self.wait_quiet()
        for name, job, rec in jobs:
            exp = next(r for r in self.model.records if r.addr == rec)
            ok = self.check_record(rec, job, exp.status)
            if not ok:
                self.logger.error(f"case '{name}'")
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        exp_count = self.model.reg_read(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        self.sb.expect(count == exp_count, f"DESC fault count {count}, model {exp_count}")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, "irq_fault not raised (log faults)")
        self.check_memory("memory after part one")
        await self.check_ring_regs()

        # Part two: default severity, the bad descriptor aborts the job.
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.clear_faults()
        job = 0x60
        copy, rec, _ = self.copy_job(job, 2 * self.cfg.beat_bytes)
        await self.submit(0, copy[:1] + [D.opcode_only(0x7F, job)] + copy[1:])
        cons, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the abort")
        await self.check_fault_record("fault record of an aborting descriptor error")
        await self.check_ring_regs()
        self.check_memory("memory after part two")

        # A descriptor outside a job: a DESC fault while no job runs (ring
        # state and fault record as the model has them).
        await self.clear_faults()
        await self.restart_ring(0)
        await self.submit(0, [D.nop(0x61)])
        await self.wait_ring(0)
        await self.wait_status_idle()
        await self.check_fault_record("fault record of a descriptor outside a job")
        await self.check_ring_regs()

        # Clean job afterwards.
        await self.clear_faults()
        await self.restart_ring(0)
        copy, rec, _ = self.copy_job(0x62, 2 * self.cfg.beat_bytes)
        await self.submit(0, copy)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec, 0x62, D.ST_OK)
        self.check_memory("memory at the end")
        self.logger.info(f"ring 0 at {(await self.ring_state(0))}, "
                         f"RING_PROD {await self.regs.rd(ring_reg(0, D.RING_PROD))}")
