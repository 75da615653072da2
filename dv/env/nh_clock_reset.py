"""Clocks, resets and the core-cycle count of the testbench."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time

CORE_PERIOD_PS = 2500


class NhClockReset:
    """Drives clk (400 MHz), clk_reg at ``ratio`` times the core period with a
    random phase, and the two active-low resets; counts core cycles.

    ``cycle`` is the number of core clock periods since the clocks started;
    every agent time-stamps its events with it.
    """

    def __init__(self, dut, ratio=4.0, phase_ps=0):
        self.dut = dut
        self.ratio = float(ratio)
        self.reg_period_ps = max(2, int(round(CORE_PERIOD_PS * self.ratio / 2)) * 2)
        self.phase_ps = int(phase_ps)
        self.in_reset = True

    def start(self):
        """Start both clocks, low, so that the first rising edges come after
        ``reset`` has asserted the resets."""
        self.in_reset = True
        self._reg_clock_drv = None
        self.dut.clk.value = 0
        self.dut.clk_reg.value = 0
        self.dut.rst_n.value = 1
        self.dut.rst_reg_n.value = 1
        cocotb.start_soon(Clock(self.dut.clk, CORE_PERIOD_PS, unit="ps").start(start_high=False))
        self._reg_clock = cocotb.start_soon(self._start_reg_clock())

    async def set_reg_ratio(self, ratio, phase_ps=0):
        """Restart clk_reg at a new ratio to the core period (between
        accesses: the two clocks are unrelated, so any ratio and phase is
        legal at any time)."""
        self.ratio = float(ratio)
        self.reg_period_ps = max(2, int(round(CORE_PERIOD_PS * self.ratio / 2)) * 2)
        self.phase_ps = int(phase_ps)
        await self._reg_clock
        self._reg_clock_drv.stop()
        self.dut.clk_reg.value = 0
        self._reg_clock = cocotb.start_soon(self._start_reg_clock())
        await RisingEdge(self.dut.clk_reg)

    @property
    def cycle(self):
        return int(get_sim_time("ps")) // CORE_PERIOD_PS

    async def _start_reg_clock(self):
        await Timer(2 + self.phase_ps, unit="ps")
        self._reg_clock_drv = Clock(self.dut.clk_reg, self.reg_period_ps, unit="ps")
        self._reg_clock_drv.start(start_high=False)

    async def reset(self, core_cycles=24, reg_cycles=6):
        """Hold both resets, then release the register reset and the core reset
        independently (each domain synchronizes its own)."""
        self.in_reset = True
        # The drivers of cocotbext-axi follow their reset on value changes
        # only, and from a random initial state a reset input may already be
        # low: a short high step makes the falling edge certain.
        self.dut.rst_n.value = 1
        self.dut.rst_reg_n.value = 1
        await Timer(1, unit="ps")
        self.dut.rst_n.value = 0
        self.dut.rst_reg_n.value = 0
        await ClockCycles(self.dut.clk, core_cycles)
        await ClockCycles(self.dut.clk_reg, reg_cycles)
        await RisingEdge(self.dut.clk_reg)
        self.dut.rst_reg_n.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        # Each domain's reset synchronizer holds its reset for two more edges;
        # start traffic only after both have let go.
        await ClockCycles(self.dut.clk_reg, 4)
        await ClockCycles(self.dut.clk, 4)
        self.in_reset = False

    async def cycles(self, n):
        await ClockCycles(self.dut.clk, int(n))
