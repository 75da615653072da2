"""Response timeouts (DMA errors): a read burst whose R beats never come and a
write burst whose B never comes, with AXI_TIMEOUT programmed to 400 cycles.
Each descriptor must complete with AXI_TIMEOUT and one DMA_TIMEOUT fault
event carrying its job and the burst's AxADDR; the channels then carry out
clean transfers in both directions (the pool recovers). A command processor
read of a dropped burst answers SLVERR on cp_rd_data_resp."""

import pyuvm
from cocotb.triggers import ClockCycles

from dma_base_test import DmaBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_AXI_TIMEOUT = 0x71E


@pyuvm.test()
class TestDmaTimeout(DmaBaseTest):
    """Dropped R and B: TIMEOUT status, fault event, recovery."""

    SEED = SEED_AXI_TIMEOUT
    AXI_TIMEOUT = 400
    CHECK_BURSTS = True

    async def body(self):
        beat = self.p.beat
        for k, (side, direction) in enumerate((("read", D.DIR_RD), ("write", D.DIR_WR))):
            rb = 2 * beat + 3
            mem = self.mem_alloc(3 * 4096, 4096) + 5
            mem_rs = 4096
            self.mem_cfg.add_error(mem + mem_rs, mem + mem_rs + 1, "drop", side)
            spad = self.spad_alloc(3 * rb + 16, 8)
            if direction == D.DIR_WR:
                await self.spad_fill(spad, spad + 3 * rb)
            res = self.submit(D.dma(0x70 + k, k, direction, mem, spad, rb, rows=3,
                                    mem_rs=mem_rs, spad_rs=rb))
            assert res.status == D.ST_AXI_TIMEOUT
            await self.wait_done(limit=20 * self.AXI_TIMEOUT)
        # Recovery: more bursts than the pool on every channel.
        for ch in range(4):
            for direction in (D.DIR_RD, D.DIR_WR):
                rows = 2 * self.p.rd_bursts
                rb = beat + 1
                mem = self.mem_alloc(rows * rb * 2) + ch
                spad = self.spad_alloc(rows * rb + 16, 8)
                if direction == D.DIR_WR:
                    await self.spad_fill(spad, spad + rows * rb)
                self.submit(D.dma(0x78, ch, direction, mem, spad, rb, rows=rows,
                                  mem_rs=2 * rb, spad_rs=rb))
            await self.wait_done()
        # Command processor read of a dropped burst.
        addr = self.mem_alloc(4096, 4096)
        self.mem_cfg.add_error(addr, addr + 1, "drop", "read")
        beats = await self.env.cp.read(addr, 2, limit=40 * self.AXI_TIMEOUT)
        if not beats or not beats[-1][1] or beats[-1][2] != D.RESP_SLVERR:
            self.sb.error(f"command processor read of a dropped burst: {beats}")
        await ClockCycles(self.dut.clk, 10)
