"""Monitor of the DMA fault event port (Fault event ports)."""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge


class DmaFaultMonitor(pyuvm.uvm_component):
    """Records every event (cycle, source, job, info) and hands it to the
    scoreboard."""

    def __init__(self, name, parent, dut, clocks, scoreboard):
        super().__init__(name, parent)
        self.dut = dut
        self.clocks = clocks
        self.sb = scoreboard
        self.events = []
        self.spad_events = []

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.flt_valid.value):
                ev = (self.clocks.cycle, int(dut.flt_src.value), int(dut.flt_job.value),
                      int(dut.flt_info.value))
                self.events.append(ev)
                self.sb.fault(*ev)
            if int(dut.spad_flt_valid.value):
                self.spad_events.append((self.clocks.cycle, int(dut.spad_flt_src.value),
                                         int(dut.spad_flt_info.value)))
