"""Descriptor errors (command processor unit page, "CTRL commands and jobs";
Descriptors, jobs and numerics, Opcodes and Statuses; Fault sources, DESC):
with DESC at log severity, one job holds an unknown opcode, a NOP and a
FENCE with nonzero body words, a JOB_BEGIN inside the job, a DMA with
another job's id, and SELECT and ATTN (engines absent from ENG_PRESENT)
between valid commands: none of them reaches an engine port, each raises
DESC with the running job's id and its descriptor address, the valid
commands still run and the record's status is the first error's
(DESC_ERR). With the default severity (abort) an unknown opcode aborts its
job (no record, ring halted); a descriptor outside a job is reported with
its own JOB field and aborts nothing. Records, events and ring registers
against the reference model."""

import pyuvm
from cocotb.triggers import ClockCycles

from cp_base_test import CpBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CP_DESC = 0xDE5D


@pyuvm.test()
class TestCpDescErrors(CpBaseTest):
    """Static and job checks, NO_ENGINE, log and abort severities."""

    SEED = SEED_CP_DESC

    def configure(self):
        self.sb.allow_refetch = True
        for e in range(self.p.PORTS):
            self.eng.cfg[e].ready_prob = 0.8
            self.eng.cfg[e].cpl_delay = (2, 30)

    def set_desc_severity(self, sev):
        self.env.faults.set_severity(D.FLT_DESC, sev)
        self.model.faults.sev[D.FLT_DESC] = sev

    def bad_descs(self, job):
        p = self.prog
        unknown = D.words_of(D.nop(job))
        unknown[0] = (unknown[0] & ~0xFF) | 0x7F
        nop_body = D.words_of(D.nop(job))
        nop_body[2] = 0x1
        fence_body = D.words_of(D.fence(job))
        fence_body[9] = 0x80000000
        return [
            p.ctrl(D.raw(unknown)),
            p.ctrl(D.raw(nop_body)),
            p.ctrl(D.raw(fence_body)),
            p.ctrl(D.job_begin(job)),
            p.dma(job ^ 0x01, 2),
            p.vec(job, D.OP_SELECT),
            p.vec(job, D.OP_ATTN),
        ]

    async def body(self):
        p = self.prog
        self.set_desc_severity(D.SEV_LOG)
        job = 0xF0
        body = [p.dma(job, 0)]
        for bad in self.bad_descs(job):
            body += [bad, p.engine_cmd(job, int(self.rng.integers(0, 6)) % 5)]
        cmds = await self.submit(0, self.job(job, body))
        await self.wait_idle()
        for c in cmds:
            if c.st != D.ST_OK or D.decode(c.desc)["job"] != job:
                self.sb.expect(c.offered is None, f"{c.name} reached an engine")
        descs = self.env.faults.of_src(D.FLT_DESC)
        self.sb.expect(len(descs) == 7, f"{len(descs)} DESC events, 7 bad descriptors")
        # Default severity: the unknown opcode aborts its job.
        self.set_desc_severity(D.SEV_ABORT)
        job = 0xF4
        self.model.run()
        unknown = D.words_of(D.nop(job))
        unknown[0] = (unknown[0] & ~0xFF) | 0x66
        held = p.dma(job, 0)
        self.eng.cfg[0].hold.add(held[0])
        await self.submit(0, self.job(job, [held, p.ctrl(D.raw(unknown)), p.dma(job, 1)]))
        await self.wait_for(lambda: self.env.faults.of_src(D.FLT_DESC) and
                            len(self.env.faults.of_src(D.FLT_DESC)) > 7, "DESC of the job")
        self.aborted(job)
        await self.wait_idle()
        self.sb.expect(self.regs.state[0] == D.RING_ST_HALTED, "ring 0 not halted")
        await self.regs.restart(0)
        self.model.restart(0)
        await ClockCycles(self.dut.clk, 4)
        # Outside a job: reported with its own JOB field, nothing aborted.
        await self.submit(0, [p.ctrl(D.nop(0x5A))])
        await self.wait_idle()
        await self.submit(0, self.job(0xF8, [p.dma(0xF8, 3), p.matmul(0xF8)]))
        await self.wait_idle()
