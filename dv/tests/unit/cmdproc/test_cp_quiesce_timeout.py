"""Quiesce timeout (command processor unit page, "Abort sequence", HALT;
Fault sources, QUIESCE): QUIESCE_LIMIT 300, a software abort during a job,
and the ARRAY engine never raises ``quiesced``. Expected from the
specification: a QUIESCE event (job id of the running job, info bit 4 for
ARRAY and no other engine bit) once the quiesce timer expires, about 300
cycles after ``abort_req`` rose; the fault manager answers with
``flt_fatal`` (QUIESCE is fatal by default); then ``abort_req``,
``cp_aborting`` and ``cp_busy`` stay high until reset, nothing is offered
and nothing more is fetched (a further job doorbelled on ring 1 stays
untouched). The reference model does not model the quiesce timer."""

import pyuvm
from cocotb.triggers import ClockCycles

from cp_base_test import CpBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CP_QUIESCE = 0x0E5C
LIMIT = 300
ARRAY = D.DEFS["NH_ENG_ARRAY"]


@pyuvm.test()
class TestCpQuiesceTimeout(CpBaseTest):
    """Engines that never quiesce: fatal QUIESCE fault, command processor halted."""

    SEED = SEED_CP_QUIESCE
    QUIESCE_LIMIT = LIMIT
    USE_MODEL = False

    def configure(self):
        for e in range(self.p.PORTS):
            self.eng.cfg[e].cpl_delay = (100, 200)
        self.eng.cfg[ARRAY].never_quiesce = True

    async def body(self):
        p = self.prog
        job_id = 0xD0
        await self.submit(0, self.job(job_id, [p.dma(job_id, 0), p.matmul(job_id),
                                               p.dma(job_id, 1), p.matmul(job_id)]))
        await self.wait_for(lambda: sum(1 for c in self.sb.cmds if c.job == job_id and
                                        c.accepted is not None) >= 2, "commands in flight")
        await self.regs.sw_abort()
        await self.wait_for(lambda: self.sb.abort_cycles, "abort_req")
        rise = self.sb.abort_cycles[-1]
        self.aborted(job_id)
        await self.wait_for(lambda: self.env.faults.of_src(D.FLT_QUIESCE), "the QUIESCE event",
                            limit=LIMIT + 200)
        q = self.env.faults.of_src(D.FLT_QUIESCE)
        if q:
            cycle, _, job, info = q[0]
            self.logger.info(f"QUIESCE event {cycle - rise} cycles after abort_req, info "
                             f"{info:#x}")
            self.sb.expect(LIMIT <= cycle - rise <= LIMIT + 16,
                           f"QUIESCE event {cycle - rise} cycles after abort_req, limit {LIMIT}")
            self.sb.expect(job == job_id, f"QUIESCE job {job:#x}")
            self.sb.expect(info & 0xFF == 1 << ARRAY, f"QUIESCE info {info:#x}: engine bits "
                           f"should name ARRAY only")
        n_reads = len(self.env.mem.reads)
        await self.submit(1, self.job(job_id + 1, [p.dma(job_id + 1, 2)]))
        await ClockCycles(self.dut.clk, 400)
        self.sb.expect(len(self.env.mem.reads) == n_reads, "descriptors fetched after the "
                       "fatal quiesce timeout")
        st = self.regs.status
        self.sb.expect(int(self.dut.abort_req.value) == 1, "abort_req fell after the timeout")
        self.sb.expect(st.get("aborting") == 1 and st.get("busy") == 1,
                       f"status after the timeout {st}")
        self.sb.expect(self.env.faults.fatal, "QUIESCE did not reach fatal severity")
        srcs = [D.FAULT_NAMES[e[1]] for e in self.env.faults.events]
        self.sb.expect(srcs == ["SW_ABORT", "QUIESCE"], f"fault events {srcs}")

    async def final_checks(self):
        # The command processor stays halted: only the memory port and the
        # engine ports are checked.
        sb = self.sb
        sb.check_fetch(self.env.mem.reads, self.regs)
        self.sb.expect(not self.env.mem.writes, "record written for the aborted job")
        for c in sb.cmds:
            if c.job == 0xD1:
                sb.expect(c.offered is None, f"{c.name} offered after the fatal timeout")
