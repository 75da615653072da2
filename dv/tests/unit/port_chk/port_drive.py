"""Driver of every input of a stand-alone nh_eng_port_chk (two ports)."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge


class PortDrive:
    """``cycle`` applies values after a falling edge and waits for the
    rising edge that samples them; inputs not named keep their value.
    ``cmd_valid`` and ``cmd_ready`` are two-bit vectors (bit p: port p)."""

    def __init__(self, dut):
        self.dut = dut

    @classmethod
    async def started(cls):
        drive = cls(cocotb.top)
        await drive.start()
        return drive

    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 10, unit="ns").start())
        d.cmd_valid.value = 0
        d.cmd_ready.value = 0
        d.abort_req.value = 0
        d.rst.value = 1
        await ClockCycles(d.clk, 4)
        await FallingEdge(d.clk)
        d.rst.value = 0
        await RisingEdge(d.clk)

    async def cycle(self, **values):
        await FallingEdge(self.dut.clk)
        for name, value in values.items():
            getattr(self.dut, name).value = value
        await RisingEdge(self.dut.clk)

    async def idle(self, n=1):
        for _ in range(n):
            await self.cycle()
