"""Reset under traffic: with reads, writes and scratchpad-to-scratchpad
copies in flight on all four channels, rst_n is pulsed. After the reset
the DMA must be idle (no AR or AW, no completion, busy low) until new
commands come, the scratchpad sweeps to zero again, and new transfers in
every direction on every channel complete correctly against the model.
Memory bytes that the interrupted descriptors could write are not
determined."""

import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from dma_base_test import DmaBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_RESET_TRAFFIC = 0x7E57


@pyuvm.test()
class TestDmaResetTraffic(DmaBaseTest):
    """rst_n pulse in the middle of traffic, then clean operation."""

    SEED = SEED_RESET_TRAFFIC

    async def traffic(self, job, rows):
        beat = self.p.beat
        for ch in range(4):
            for direction in (D.DIR_RD, D.DIR_WR, D.DIR_S2S):
                rb = 2 * beat + 3 + ch
                spad = self.spad_alloc(rows * rb + 32, 8) + 1
                if direction == D.DIR_S2S:
                    src = self.spad_alloc(rows * rb + 32, 8) + 3
                    await self.spad_fill(src, src + rows * rb)
                    mem, mem_rs = src, rb
                else:
                    mem = self.mem_alloc(rows * 2 * rb + 64) + ch
                    mem_rs = 2 * rb
                if direction == D.DIR_WR:
                    await self.spad_fill(spad, spad + rows * rb)
                self.submit(D.dma(job, ch, direction, mem, spad, rb, rows=rows, mem_rs=mem_rs,
                                  spad_rs=rb))

    async def body(self):
        await self.traffic(0x31, 4 * self.p.rd_bursts)
        axi = self.env.axi
        for _ in range(20000):
            await RisingEdge(self.dut.clk)
            if len(axi.ar) >= self.p.rd_bursts and len(axi.w) >= 4:
                break
        # Everything in flight is lost with the reset.
        self.sb.abort_all()
        self.env.eng.flush()
        await self.clocks.reset(cycles=6)
        self.env.eng.flush()
        release = self.cycle()
        for _ in range(self.p.spad_words // self.p.banks + 200):
            await FallingEdge(self.dut.clk)
            if int(self.dut.spad_init_done.value):
                break
        self.sb.spad[:] = 0
        self.sb.spad_undet[:] = False
        await ClockCycles(self.dut.clk, 20)
        late = [a for a in axi.ar + axi.aw if a[0] >= release]
        done = [c for ch in self.env.eng.completions for c, _ in ch if c >= release]
        if late or done or int(self.dut.busy.value):
            self.sb.error(f"after the reset: {len(late)} AR/AW, {len(done)} completions, busy "
                          f"{int(self.dut.busy.value):#x}")
        self.sb.spad_regions.clear()
        await self.traffic(0x32, 6)
        await self.wait_done()
