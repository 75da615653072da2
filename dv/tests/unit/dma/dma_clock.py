"""Core clock, reset and cycle count of the DMA unit testbench (the interface
the shared memory agent expects: ``cycle`` and ``in_reset``)."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time

PERIOD_PS = 2500


class DmaClock:
    """400 MHz clock and the active-low synchronous reset rst_n."""

    def __init__(self, dut):
        self.dut = dut
        self.in_reset = True

    @property
    def cycle(self):
        return int(get_sim_time("ps")) // PERIOD_PS

    def start(self):
        self.dut.rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_PS, unit="ps").start())

    async def reset(self, cycles=8):
        self.in_reset = True
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.in_reset = False
