"""Completion record write error (Descriptors, jobs and numerics, JOB_END;
command processor unit page, "CTRL commands and jobs", commit point; Fault
sources, CPL_WRITE): the B response of a job's record write is SLVERR. The
command processor raises CPL_WRITE with the running job's id and the record
address; at the default severity (abort) the job is aborted after all, its
ring halts. With CPL_WRITE at log severity the next failing record only
logs: the job retires, ``cp_irq_done`` pulses and the ring goes on.
Records, events and ring registers against the reference model (which
also leaves the failed record's bytes undetermined)."""

import pyuvm
from cocotb.triggers import ClockCycles

from cp_base_test import CpBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CP_RECERR = 0x4EC3


@pyuvm.test()
class TestCpRecordError(CpBaseTest):
    """CPL_WRITE at abort and at log severity."""

    SEED = SEED_CP_RECERR

    def configure(self):
        self.sb.allow_refetch = True
        for e in range(self.p.PORTS):
            self.eng.cfg[e].cpl_delay = (2, 20)

    def bad_record(self):
        rec = self.rec_addr()
        beat = self.p.beat
        self.env.mem.errors.append((rec, rec + 16, "write", None))
        self.model.axi_error(rec - rec % beat, rec + 16, "slverr", "write")
        return rec

    async def body(self):
        p = self.prog
        rec = self.bad_record()
        await self.submit(0, self.job(0x51, [p.dma(0x51, 0)], rec=rec))
        await self.wait_idle()
        self.aborted(0x51)
        ev = self.env.faults.of_src(D.FLT_CPL_WRITE)
        self.sb.expect(ev and ev[0][3] == rec and ev[0][2] == 0x51,
                       f"CPL_WRITE events {ev}, record at {rec:#x}")
        self.sb.expect(self.regs.state[0] == D.RING_ST_HALTED, "ring 0 not halted")
        await self.regs.restart(0)
        self.model.restart(0)
        await ClockCycles(self.dut.clk, 4)
        self.env.faults.set_severity(D.FLT_CPL_WRITE, D.SEV_LOG)
        self.model.faults.sev[D.FLT_CPL_WRITE] = D.SEV_LOG
        rec2 = self.bad_record()
        await self.submit(0, self.job(0x52, [p.matmul(0x52)], rec=rec2))
        await self.submit(0, self.job(0x53, [p.dma(0x53, 1)]))
        await self.wait_idle()
        self.sb.expect(self.regs.state[0] == D.RING_ST_IDLE, "ring 0 not idle")
