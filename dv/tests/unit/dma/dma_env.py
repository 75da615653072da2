"""Environment of the DMA unit testbench: the memory agent (cocotbext-axi
channels with latency, reordering, interleaving, stalls and errors), the
engine, command processor and scratchpad agents, the fault monitor, the AXI
observer and the scoreboard."""

import pyuvm

from dma_axi_observer import DmaAxiObserver
from dma_cp_agent import DmaCpAgent
from dma_engine_agent import DmaEngineAgent
from dma_fault_monitor import DmaFaultMonitor
from dma_scoreboard import DmaScoreboard
from dma_spad_port import DmaSpadPort
from env.nh_mem_agent import NhMemAgent


class DmaEnv(pyuvm.uvm_env):
    """Built by DmaBaseTest."""

    def __init__(self, name, parent, dut, params, clocks, mem_cfg, rng):
        super().__init__(name, parent)
        self.dut = dut
        self.p = params
        self.clocks = clocks
        self.mem_cfg = mem_cfg
        self.rng = rng

    def build_phase(self):
        self.mem = NhMemAgent("mem", self, self.dut, self.clocks, self.mem_cfg, self.rng)
        self.sb = DmaScoreboard("sb", self, self.p, self.mem_cfg, self.mem_cfg.size)
        self.eng = DmaEngineAgent("eng", self, self.dut, self.clocks, self.sb)
        self.cp = DmaCpAgent("cp", self, self.dut, self.p, self.clocks)
        self.spad = DmaSpadPort("spad", self, self.dut, self.p)
        self.faults = DmaFaultMonitor("faults", self, self.dut, self.clocks, self.sb)
        self.axi = DmaAxiObserver("axi", self, self.dut, self.clocks)

    def start(self):
        self.eng.start()
        self.cp.start()
        self.faults.start()
        self.axi.start()
