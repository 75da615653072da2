"""Environment of the command processor unit testbench: the memory port
agent (the DMA's command processor port and memory), the engine agent (the
eight issue ports and the abort handshake), the fault manager agent, the
register file agent, the scoreboard and the cycle watchdog."""

import pyuvm

from cp_engine_agent import CpEngineAgent
from cp_fault_agent import CpFaultAgent
from cp_mem_agent import CpMemAgent
from cp_reg_agent import CpRegAgent
from cp_scoreboard import CpScoreboard
from env.nh_watchdog import NhWatchdog


class CpEnv(pyuvm.uvm_env):
    """Built by CpBaseTest."""

    def __init__(self, name, parent, dut, params, clocks, rng, mem_size, cycle_limit):
        super().__init__(name, parent)
        self.dut = dut
        self.p = params
        self.clocks = clocks
        self.rng = rng
        self.mem_size = mem_size
        self.cycle_limit = cycle_limit

    def build_phase(self):
        self.sb = CpScoreboard("sb", self, self.p, self.clocks)
        self.mem = CpMemAgent("mem", self, self.dut, self.p, self.clocks, self.rng,
                              self.mem_size)
        self.eng = CpEngineAgent("eng", self, self.dut, self.p, self.clocks, self.sb, self.mem,
                                 self.rng)
        self.faults = CpFaultAgent("faults", self, self.dut, self.clocks, self.rng)
        self.regs = CpRegAgent("regs", self, self.dut, self.clocks, self.sb)
        self.watchdog = NhWatchdog("watchdog", self, self.dut, self.clocks, self.cycle_limit)

    def start(self):
        self.mem.start()
        self.eng.start()
        self.faults.start()
        self.regs.start()
