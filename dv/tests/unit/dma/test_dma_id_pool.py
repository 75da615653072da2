"""ID pool and outstanding limit (DMA, AXI): with long memory latency
(60 to 90 cycles for reads, 40 to 60 for B), reordering and interleaving,
four channels issue many bursts in both directions. Channel bursts must use
read IDs 0..RD_BURSTS-1 and write IDs 0..WR_BURSTS-1, never reuse an ID
that is outstanding, never have more than RD_BURSTS reads or WR_BURSTS
writes outstanding, and reach those limits (the pool is used fully); every
ID is reused many times. Data is checked against the model."""

import pyuvm

from dma_base_test import DmaBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_ID_POOL = 0x1D


@pyuvm.test()
class TestDmaIdPool(DmaBaseTest):
    """IDs within the pool, no reuse while outstanding, limit reached."""

    SEED = SEED_ID_POOL

    def mem_config(self):
        return NhMemConfig(rd_lat=(60, 90), wr_lat=(40, 60), r_stall=0.05, w_stall=0.05,
                           reorder=True, interleave=True, size=self.MEM_SIZE)

    def check_pool(self, name, issues, closes, pool, cp_id):
        events = [(c, 1, i) for c, _, i, _, _ in issues if i != cp_id]
        events += [(c, -1, i) for c, i in closes if i != cp_id]
        # A response in the cycle of a new issue frees its ID first.
        events.sort(key=lambda e: (e[0], e[1]))
        live = set()
        peak = 0
        uses = {}
        for c, kind, i in events:
            if kind == 1:
                if i >= pool:
                    self.sb.error(f"{name} ID {i} outside the pool of {pool} (cycle {c})")
                if i in live:
                    self.sb.error(f"{name} ID {i} reused while outstanding (cycle {c})")
                live.add(i)
                uses[i] = uses.get(i, 0) + 1
                peak = max(peak, len(live))
            else:
                live.discard(i)
        self.logger.info(f"{name}: peak {peak} outstanding of {pool}, uses per ID {uses}")
        if peak > pool:
            self.sb.error(f"{name}: {peak} bursts outstanding, limit {pool}")
        if peak < pool:
            self.sb.error(f"{name}: only {peak} bursts outstanding at most, pool {pool}")
        if len(uses) != pool or min(uses.values()) < 3:
            self.sb.error(f"{name}: IDs not all reused: {uses}")

    async def body(self):
        beat = self.p.beat
        rows = 6 * self.p.rd_bursts
        rb = 2 * beat + 3
        for ch in range(4):
            mem = self.mem_alloc(rows * 2 * rb + 64) + ch
            spad = self.spad_alloc(rows * rb + 64, 8)
            self.submit(D.dma(0x50 + ch, ch, D.DIR_RD, mem, spad, rb, rows=rows,
                              mem_rs=2 * rb, spad_rs=rb))
        await self.wait_done()
        await self.check_spad()
        self.sb.spad_regions.clear()
        wrows = 6 * self.p.wr_bursts
        for ch in range(4):
            spad = self.spad_alloc(wrows * rb + 64, 8)
            await self.spad_fill(spad, spad + wrows * rb)
            mem = self.mem_alloc(wrows * 2 * rb + 64) + 2 * ch
            self.submit(D.dma(0x58 + ch, ch, D.DIR_WR, mem, spad, rb, rows=wrows,
                              mem_rs=2 * rb, spad_rs=rb))
        await self.wait_done()
        axi = self.env.axi
        rlast = [(c, i) for c, i, last in axi.r if last]
        self.check_pool("read", axi.ar, rlast, self.p.rd_bursts, self.p.cp_rd_id)
        self.check_pool("write", axi.aw, axi.b, self.p.wr_bursts, self.p.cp_wr_id)
