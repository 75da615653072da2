"""AXI4-Lite register agent on the s_axil_* port (clk_reg domain)."""

import pyuvm
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from cocotbext.axi.constants import AxiResp

from env.nh_pause import NhPause
from env.nh_pause_group import NhPauseGroup


class NhRegError(Exception):
    """A register access answered other than expected."""


class NhRegAgent(pyuvm.uvm_component):
    """cocotbext-axi AxiLiteMaster on clk_reg, with optional back-pressure.

    ``read(off)`` and ``write(off, value)`` return the value and the response
    code; ``rd(off)`` and ``wr(off, value)`` insist on OKAY. ``stall`` is the
    probability per cycle of a stall on each of the five channels (VALID held
    off on AW, W and AR; READY low on B and R).
    """

    def __init__(self, name, parent, dut, rng, stall=0.0, stall_len=5):
        super().__init__(name, parent)
        self.dut = dut
        self.rng = rng
        self.stall = stall
        self.stall_len = stall_len
        self.accesses = 0

    def build_phase(self):
        bus = AxiLiteBus.from_prefix(self.dut, "s_axil")
        self.master = AxiLiteMaster(bus, self.dut.clk_reg, self.dut.rst_reg_n,
                                    reset_active_level=False)
        # One task drives the five channels' stall patterns (env.nh_pause_group).
        self.pauses = NhPauseGroup(self.dut.clk_reg)
        self.set_stall(self.stall)

    def set_stall(self, prob, max_len=None):
        self.stall = prob
        if max_len is not None:
            self.stall_len = max_len
        pairs = []
        for chan in self._channels():
            if prob > 0.0:
                pairs.append((chan, NhPause(self.rng, prob, self.stall_len)))
            else:
                chan.clear_pause_generator()
        self.pauses.set(pairs)

    def _channels(self):
        return (self.master.write_if.aw_channel, self.master.write_if.w_channel,
                self.master.write_if.b_channel, self.master.read_if.ar_channel,
                self.master.read_if.r_channel)

    def release_bus(self):
        """Hold the master's five channel drivers in their reset (VALID and
        READY low, nothing driven after), so that another driver can own the
        port; ``take_bus`` lets them run again. Call both between accesses."""
        for chan in self._channels():
            chan.assert_reset(True)

    def take_bus(self):
        for chan in self._channels():
            chan.assert_reset(False)

    async def read(self, off):
        rsp = await self.master.read(int(off), 4)
        self.accesses += 1
        return int.from_bytes(rsp.data, "little"), int(rsp.resp)

    async def write(self, off, value, nbytes=4):
        """Write ``nbytes`` bytes of ``value`` at ``off`` (byte strobes follow)."""
        data = int(value & ((1 << (8 * nbytes)) - 1)).to_bytes(nbytes, "little")
        rsp = await self.master.write(int(off), data)
        self.accesses += 1
        return int(rsp.resp)

    async def rd(self, off):
        value, resp = await self.read(off)
        if resp != AxiResp.OKAY:
            raise NhRegError(f"read of 0x{off:03x} answered {resp}")
        return value

    async def wr(self, off, value):
        resp = await self.write(off, value)
        if resp != AxiResp.OKAY:
            raise NhRegError(f"write of 0x{off:03x} answered {resp}")
