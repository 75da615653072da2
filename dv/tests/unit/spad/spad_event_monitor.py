"""Monitor of the scratchpad fault event port and the ecc_sbe / ecc_dbe
pulses (Fault event ports; Scratchpad control)."""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from model import nh_desc as D

PERIOD_PS = 2500


class SpadEventMonitor(pyuvm.uvm_component):
    """Checks that each event has exactly the matching ecc pulse in its cycle
    and job 0, and passes (cycle, src, client, word address) to the
    scoreboard."""

    def __init__(self, name, parent, dut, params, scoreboard):
        super().__init__(name, parent)
        self.dut = dut
        self.p = params
        self.sb = scoreboard

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        amask = (1 << self.p.waddr_w) - 1
        while True:
            await FallingEdge(dut.clk)
            valid = int(dut.flt_valid.value)
            sbe = int(dut.ecc_sbe.value)
            dbe = int(dut.ecc_dbe.value)
            if not (valid or sbe or dbe):
                continue
            cycle = int(cocotb.utils.get_sim_time("ps")) // PERIOD_PS
            if not valid:
                self.sb.error(f"ecc pulse without a fault event in cycle {cycle}")
                continue
            src = int(dut.flt_src.value)
            info = int(dut.flt_info.value)
            job = int(dut.flt_job.value)
            no_job = int(dut.flt_no_job.value)
            active = int(dut.job_active.value)
            exp_job = int(dut.job_id.value) if active else 0
            if job != exp_job or no_job != (1 - active):
                self.sb.error(f"fault event with flt_job {job}, flt_no_job {no_job} in cycle "
                              f"{cycle}; job_active {active}, expected job {exp_job}")
            if src == D.FLT_SPAD_SBE:
                kind = "sbe"
                if not (sbe and not dbe):
                    self.sb.error(f"SBE event without exactly ecc_sbe in cycle {cycle}")
            elif src == D.FLT_SPAD_DBE:
                kind = "dbe"
                if not (dbe and not sbe):
                    self.sb.error(f"DBE event without exactly ecc_dbe in cycle {cycle}")
            else:
                self.sb.error(f"fault event with source {src} in cycle {cycle}")
                continue
            client = (info >> 37) & 7
            addr = info & amask
            middle = (info >> self.p.waddr_w) & ((1 << (37 - self.p.waddr_w)) - 1)
            if middle:
                self.sb.error(f"fault info {info:#x}: bits between address and client set")
            self.sb.event(cycle, kind, client, addr)
