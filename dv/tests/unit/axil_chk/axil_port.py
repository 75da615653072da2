"""Driver of every port of a stand-alone nh_axil_chk."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

IDLE = dict(awvalid=0, wvalid=0, arvalid=0, bready=1, rready=1, awready=1, wready=1,
            arready=1, bvalid=0, rvalid=0)
OKAY = 0
SLVERR = 2


class AxilPort:
    """Both sides of the checked port, driven cycle by cycle: ``cycle``
    applies values after a falling edge and waits for the rising edge that
    samples them; signals not named keep their value."""

    def __init__(self, dut):
        self.dut = dut

    @classmethod
    async def started(cls):
        port = cls(cocotb.top)
        await port.start()
        return port

    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 10, unit="ns").start())
        for name, value in IDLE.items():
            getattr(d, name).value = value
        for name in ("awaddr", "awprot", "wdata", "bresp", "araddr", "arprot", "rdata", "rresp"):
            getattr(d, name).value = 0
        d.wstrb.value = 0xF
        d.rst_n.value = 0
        await ClockCycles(d.clk, 4)
        await FallingEdge(d.clk)
        d.rst_n.value = 1
        await RisingEdge(d.clk)

    async def cycle(self, **values):
        await FallingEdge(self.dut.clk)
        for name, value in values.items():
            getattr(self.dut, name).value = value
        await RisingEdge(self.dut.clk)

    async def idle(self, n=1):
        for _ in range(n):
            await self.cycle(**IDLE)

    async def write(self, addr, data, order="together", resp=OKAY):
        if order == "aw_first":
            await self.cycle(awvalid=1, awaddr=addr)
            await self.cycle(awvalid=0, wvalid=1, wdata=data)
        elif order == "w_first":
            await self.cycle(wvalid=1, wdata=data)
            await self.cycle(wvalid=0, awvalid=1, awaddr=addr)
        else:
            await self.cycle(awvalid=1, awaddr=addr, wvalid=1, wdata=data)
        await self.cycle(awvalid=0, wvalid=0)
        await self.cycle(bvalid=1, bresp=resp)
        await self.cycle(bvalid=0)

    async def read(self, addr, data, resp=OKAY):
        await self.cycle(arvalid=1, araddr=addr)
        await self.cycle(arvalid=0)
        await self.cycle(rvalid=1, rdata=data, rresp=resp)
        await self.cycle(rvalid=0)
