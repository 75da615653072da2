"""Environment of the scratchpad unit testbench: one agent per client port,
the control agent, the fault event monitor and the scoreboard."""

import pyuvm

from spad_client_agent import SpadClientAgent
from spad_ctrl_agent import SpadCtrlAgent
from spad_event_monitor import SpadEventMonitor
from spad_params import CLIENTS
from spad_scoreboard import SpadScoreboard


class SpadEnv(pyuvm.uvm_env):
    """Built by SpadBaseTest with the DUT handle and the configuration."""

    def __init__(self, name, parent, dut, params):
        super().__init__(name, parent)
        self.dut = dut
        self.p = params

    def build_phase(self):
        self.sb = SpadScoreboard("sb", self, self.p)
        self.clients = {
            c: SpadClientAgent(f"{c}_agent", self, self.dut, self.p, c, self.sb) for c in CLIENTS
        }
        self.ctrl = SpadCtrlAgent("ctrl", self, self.dut, self.p, self.sb)
        self.events = SpadEventMonitor("events", self, self.dut, self.p, self.sb)

    def start(self):
        for agent in self.clients.values():
            agent.start()
        self.ctrl.start()
        self.events.start()

    def idle(self):
        return all(a.idle() for a in self.clients.values())
