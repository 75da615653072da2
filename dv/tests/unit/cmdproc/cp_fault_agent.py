"""Agent of the fault event port in the role of the fault manager (Fault
event ports; Fault sources): records every event of the command processor,
looks up its severity in a fault manager state of the reference model
(default severities from the reset values of FLT_SEV0 and FLT_SEV1), and
answers an abort- or fatal-severity event with a ``flt_abort`` pulse within
the specification's 6 cycles; a fatal event sets ``flt_fatal`` until reset."""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from model import nh_desc as D
from model.nh_faults import FaultManager


class CpFaultAgent(pyuvm.uvm_component):
    """``events``: (cycle, src, job, info) of every event; ``fm``: the
    model's fault manager state (tests may change severities)."""

    def __init__(self, name, parent, dut, clocks, rng):
        super().__init__(name, parent)
        self.dut = dut
        self.clocks = clocks
        self.rng = rng
        self.fm = FaultManager()
        self.events = []
        self.abort_delay = (1, 5)
        self._abort_at = []
        self.fatal = False
        dut.flt_abort.value = 0
        dut.flt_fatal.value = 0

    def start(self):
        cocotb.start_soon(self._run())

    def set_severity(self, src, sev):
        self.fm.sev[src] = sev

    def of_src(self, src):
        return [e for e in self.events if e[1] == src]

    async def _run(self):
        dut = self.dut
        pulse = 0
        while True:
            await RisingEdge(dut.clk)
            dut.flt_abort.value = pulse
            dut.flt_fatal.value = int(self.fatal)
            await FallingEdge(dut.clk)
            cycle = self.clocks.cycle
            if self.clocks.in_reset:
                self._abort_at = []
                self.fatal = False
                pulse = 0
                continue
            if int(dut.flt_valid.value):
                ev = (cycle, int(dut.flt_src.value), int(dut.flt_job.value),
                      int(dut.flt_info.value))
                self.events.append(ev)
                sev = self.fm.event(ev[1], ev[2], ev[3])
                self.logger.info(f"fault event cycle {cycle} "
                                 f"{D.FAULT_NAMES.get(ev[1], ev[1])} job {ev[2]:#x} "
                                 f"info {ev[3]:#x} severity {sev}")
                if sev != D.SEV_LOG:
                    d = int(self.rng.integers(self.abort_delay[0], self.abort_delay[1] + 1))
                    self._abort_at.append(cycle + d)
            pulse = int(any(t == cycle + 1 for t in self._abort_at))
            self._abort_at = [t for t in self._abort_at if t > cycle + 1]
            if self.fm.fatal:
                self.fatal = True
