"""Core clock, synchronous active-high reset and cycle count of the SELECT
engine unit testbench."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time

PERIOD_PS = 2500


class SelClock:
    """400 MHz ``clk`` and ``rst`` (high during reset)."""

    def __init__(self, dut):
        self.dut = dut
        self.in_reset = True

    @property
    def cycle(self):
        return int(get_sim_time("ps")) // PERIOD_PS

    def start(self):
        self.dut.rst.value = 1
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_PS, unit="ps").start())

    async def reset(self, cycles=8):
        self.in_reset = True
        await RisingEdge(self.dut.clk)
        self.dut.rst.value = 1
        await ClockCycles(self.dut.clk, cycles)
        await RisingEdge(self.dut.clk)
        self.dut.rst.value = 0
        self.in_reset = False
