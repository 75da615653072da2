"""Driver of every port of a stand-alone nh_axi4_chk."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

INCR = 1
CACHE = 0b0011
MANAGER_IDLE = dict(awvalid=0, wvalid=0, arvalid=0, bready=1, rready=1)
SUBORDINATE_IDLE = dict(awready=1, wready=1, bvalid=0, arready=1, rvalid=0)


class Axi4Port:
    """Both sides of the checked port, driven cycle by cycle.

    ``cycle(**values)`` applies the values after a falling edge (they are
    sampled at the next rising edge) and waits for that rising edge; signals
    not named keep their value. ``aw``, ``ar`` and the beat helpers fill the
    payload with legal defaults."""

    def __init__(self, dut, data_w, id_w):
        self.dut = dut
        self.beat = data_w // 8
        self.id_w = id_w

    @classmethod
    async def started(cls):
        """A port of the configuration under test, out of its first reset."""
        from env.nh_dut_config import NhDutConfig

        cfg = NhDutConfig.from_env()
        port = cls(cocotb.top, cfg.axi_data_w, cfg.axi_id_w)
        port.cfg = cfg
        await port.start()
        return port

    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 10, unit="ns").start())
        for name, value in {**MANAGER_IDLE, **SUBORDINATE_IDLE}.items():
            getattr(d, name).value = value
        for name in ("awid", "awaddr", "awlen", "awlock", "awprot", "awqos", "wdata", "wlast",
                     "bid", "bresp", "arid", "araddr", "arlen", "arlock", "arprot", "arqos",
                     "rid", "rdata", "rresp", "rlast"):
            getattr(d, name).value = 0
        full = self.beat.bit_length() - 1
        d.awsize.value = full
        d.arsize.value = full
        d.awburst.value = INCR
        d.arburst.value = INCR
        d.awcache.value = CACHE
        d.arcache.value = CACHE
        d.wstrb.value = (1 << self.beat) - 1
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
            await self.cycle(**MANAGER_IDLE, **SUBORDINATE_IDLE)

    async def aw(self, awid, addr, beats, **extra):
        await self.cycle(awvalid=1, awid=awid, awaddr=addr, awlen=beats - 1, **extra)
        await self.cycle(awvalid=0)

    async def ar(self, arid, addr, beats, **extra):
        await self.cycle(arvalid=1, arid=arid, araddr=addr, arlen=beats - 1, **extra)
        await self.cycle(arvalid=0)

    async def w_burst(self, beats, last_at=None):
        last_at = beats - 1 if last_at is None else last_at
        for n in range(beats):
            await self.cycle(wvalid=1, wdata=n, wlast=int(n == last_at))
        await self.cycle(wvalid=0, wlast=0)

    async def b(self, bid, resp=0):
        await self.cycle(bvalid=1, bid=bid, bresp=resp)
        await self.cycle(bvalid=0)

    async def r_beat(self, rid, last, resp=0):
        await self.cycle(rvalid=1, rid=rid, rlast=int(last), rresp=resp)

    async def r_burst(self, rid, beats):
        for n in range(beats):
            await self.r_beat(rid, n == beats - 1)
        await self.cycle(rvalid=0, rlast=0)
