"""Agent of the command processor memory port of nh_dma (Command processor
memory port): one read (descriptor-sized, up to a 4 KiB boundary) or one
record write at a time, as the command processor issues them; collects R
beats and B responses."""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge


class DmaCpAgent(pyuvm.uvm_component):
    """``read(addr, beats)`` returns [(data, last, resp)], ``write(addr,
    beats, data, strb)`` returns BRESP."""

    def __init__(self, name, parent, dut, params, clocks):
        super().__init__(name, parent)
        self.dut = dut
        self.p = params
        self.clocks = clocks
        self.rd_beats = []
        self.wr_resps = []
        self.stray = []
        self.rd_expect = False
        self.wr_expect = False
        dut.cp_rd_valid.value = 0
        dut.cp_rd_addr.value = 0
        dut.cp_rd_len.value = 0
        dut.cp_wr_valid.value = 0
        dut.cp_wr_addr.value = 0
        dut.cp_wr_len.value = 0
        dut.cp_wr_data.value = 0
        dut.cp_wr_strb.value = 0

    def start(self):
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.cp_rd_data_valid.value):
                beat = (int(dut.cp_rd_data.value), int(dut.cp_rd_data_last.value),
                        int(dut.cp_rd_data_resp.value))
                (self.rd_beats if self.rd_expect else self.stray).append(beat)
            if int(dut.cp_wr_resp_valid.value):
                resp = int(dut.cp_wr_resp.value)
                (self.wr_resps if self.wr_expect else self.stray).append(resp)

    async def read(self, addr, beats, limit=20000):
        dut = self.dut
        self.rd_beats = []
        self.rd_expect = True
        await RisingEdge(dut.clk)
        dut.cp_rd_valid.value = 1
        dut.cp_rd_addr.value = addr
        dut.cp_rd_len.value = beats - 1
        while True:
            await FallingEdge(dut.clk)
            if int(dut.cp_rd_ready.value):
                break
        await RisingEdge(dut.clk)
        dut.cp_rd_valid.value = 0
        for _ in range(limit):
            if self.rd_beats and self.rd_beats[-1][1]:
                break
            await RisingEdge(dut.clk)
        self.rd_expect = False
        return list(self.rd_beats)

    async def write(self, addr, beats, data, strb, limit=20000):
        dut = self.dut
        self.wr_resps = []
        self.wr_expect = True
        await RisingEdge(dut.clk)
        dut.cp_wr_valid.value = 1
        dut.cp_wr_addr.value = addr
        dut.cp_wr_len.value = beats - 1
        dut.cp_wr_data.value = data
        dut.cp_wr_strb.value = strb
        while True:
            await FallingEdge(dut.clk)
            if int(dut.cp_wr_ready.value):
                break
        await RisingEdge(dut.clk)
        dut.cp_wr_valid.value = 0
        for _ in range(limit):
            if self.wr_resps:
                break
            await RisingEdge(dut.clk)
        self.wr_expect = False
        return self.wr_resps[0] if self.wr_resps else None
