"""Fatal fault without a quiesce timeout (command processor unit page,
"Abort sequence", HALT; Fault sources, severity): SW_ABORT is programmed
fatal in the fault manager. A software abort during a job drains the
engines as usual, then the command processor stays halted until reset:
``abort_req`` and ``cp_aborting`` low, ``cp_busy`` low, no record, and a
job doorbelled on ring 1 afterwards is never fetched. Records, events and
ring registers against the reference model with the same severity."""

import pyuvm
from cocotb.triggers import ClockCycles

from cp_base_test import CpBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CP_FATAL = 0xFA7A


@pyuvm.test()
class TestCpFatal(CpBaseTest):
    """flt_fatal: drained, flushed, halted with abort_req low."""

    SEED = SEED_CP_FATAL

    def configure(self):
        self.env.faults.set_severity(D.FLT_SW_ABORT, D.SEV_FATAL)
        self.model.faults.sev[D.FLT_SW_ABORT] = D.SEV_FATAL
        for e in range(self.p.PORTS):
            self.eng.cfg[e].cpl_delay = (80, 160)

    async def body(self):
        p = self.prog
        job_id = 0x1F
        self.model.abort_job(job_id, src=D.FLT_SW_ABORT)
        await self.submit(0, self.job(job_id, [p.dma(job_id, 0), p.matmul(job_id),
                                               p.dma(job_id, 3)]))
        await self.wait_for(lambda: sum(1 for c in self.sb.cmds if c.job == job_id and
                                        c.accepted is not None) >= 2, "commands in flight")
        await self.regs.sw_abort()
        await self.wait_for(lambda: self.sb.abort_cycles, "abort_req")
        self.aborted(job_id)
        await self.wait_for(lambda: self.sb.abort_fall_cycles, "abort_req to fall")
        n_reads = len(self.env.mem.reads)
        await self.submit(1, self.job(0x2F, [p.dma(0x2F, 1)]))
        await ClockCycles(self.dut.clk, 300)
        self.sb.expect(self.env.faults.fatal, "no flt_fatal")
        self.sb.expect(len(self.env.mem.reads) == n_reads, "descriptors fetched after the "
                       "fatal fault")
        st = self.regs.status
        self.sb.expect(int(self.dut.abort_req.value) == 0, "abort_req high after the drain")
        self.sb.expect(st.get("aborting") == 0 and st.get("busy") == 0,
                       f"status after the fatal fault {st}")
        # Never fetched: nothing of it is expected on any port.
        self.aborted(0x2F)

    async def final_checks(self):
        await ClockCycles(self.dut.clk, 16)
        sb = self.sb
        sb.check_final()
        sb.check_fetch(self.env.mem.reads, self.regs)
        sb.check_records(self.env.mem.writes, self.regs, self.env.mem.reads,
                         self.expected_records())
        sb.check_model(self.model, self.env.faults, self.regs)
