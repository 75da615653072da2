"""Top-level pyuvm environment of Nuthatch-NPU."""

import pyuvm

from env.nh_clock_reset import NhClockReset
from env.nh_irq_monitor import NhIrqMonitor
from env.nh_mem_agent import NhMemAgent
from env.nh_reg_agent import NhRegAgent
from env.nh_scoreboard import NhScoreboard
from env.nh_watchdog import NhWatchdog


class NhEnv(pyuvm.uvm_env):
    """Clocks and resets, the AXI4 memory agent, the AXI4-Lite register agent,
    the interrupt monitor, the cycle watchdog and the scoreboard.

    ``settings`` (from the test): ``mem_cfg`` (NhMemConfig), ``clock_ratio``,
    ``reg_phase_ps``, ``reg_stall``, ``cycle_limit``, and ``rng`` (numpy
    Generator of the test's named seed).
    """

    def __init__(self, name, parent, dut, settings):
        super().__init__(name, parent)
        self.dut = dut
        self.settings = settings

    # The protocol checkers that nh_top_binds attaches to nh_npu_top (instance
    # u_top of the configuration wrapper): a test without them checks nothing
    # of the AXI4 and AXI4-Lite rules, so their absence fails the test.
    BOUND_CHECKERS = ("u_nh_axi4_chk", "u_nh_axil_chk")

    def check_binds(self):
        try:
            top = self.dut._id("u_top", extended=False)
        except AttributeError as err:
            raise AssertionError("the configuration wrapper has no instance u_top") from err
        for name in self.BOUND_CHECKERS:
            try:
                top._id(name, extended=False)
            except AttributeError as err:
                raise AssertionError(f"protocol checker {name} is not bound to nh_npu_top "
                                     "(nh_top_binds missing from the build)") from err

    def build_phase(self):
        self.check_binds()
        s = self.settings
        self.clocks = NhClockReset(self.dut, s["clock_ratio"], s.get("reg_phase_ps", 0))
        self.mem = NhMemAgent("mem", self, self.dut, self.clocks, s["mem_cfg"], s["rng"])
        self.regs = NhRegAgent("regs", self, self.dut, s["rng"], s.get("reg_stall", 0.0))
        self.irq = NhIrqMonitor("irq", self, self.dut, self.clocks)
        self.watchdog = NhWatchdog("watchdog", self, self.dut, self.clocks, s["cycle_limit"])
        self.scoreboard = NhScoreboard("scoreboard", self)
        # Clocks and resets run from time zero so that every driver starts
        # inside reset, whatever the random initial state of the design.
        self.clocks.start()
