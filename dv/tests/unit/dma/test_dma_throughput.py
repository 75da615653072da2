"""DMA read throughput target (requirements, targets; architecture, how the
targets are measured): macrocell, one channel, a 3-D read of 64 KiB in
256-byte rows (16 rows x 16 planes) at a non-contiguous row stride and plane
stride, starting 5 bytes past a beat boundary, memory read latency 100
cycles, no stalls and no R back-pressure from the memory. Measured: R beats
divided by the cycles from the first AR to the last R beat. The test prints
the figure and fails below 90%; the data is checked against the model."""

import pyuvm

from dma_base_test import DmaBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("macrocell",)
SEED_DMA_THROUGHPUT = 0x7090
TARGET = 0.90


@pyuvm.test()
class TestDmaThroughput(DmaBaseTest):
    """64 KiB 3-D read at 100-cycle latency: at least 90% R-beat occupancy."""

    SEED = SEED_DMA_THROUGHPUT
    MEM_SIZE = 8 << 20

    def mem_config(self):
        return NhMemConfig(rd_lat=(100, 100), wr_lat=(1, 1), reorder=False, interleave=False,
                           size=self.MEM_SIZE)

    async def body(self):
        rb, rows, planes = 256, 16, 16
        mem_rs = 384
        mem_ps = rows * mem_rs + 1024
        mem = self.mem_alloc(mem_ps * planes + 4096, 4096) + 5
        spad = self.spad_alloc(rb * rows * planes, 8)
        self.submit(D.dma(0xC0, 0, D.DIR_RD, mem, spad, rb, rows=rows, planes=planes,
                          mem_rs=mem_rs, mem_ps=mem_ps, spad_rs=rb, spad_ps=rb * rows))
        await self.wait_done()
        axi = self.env.axi
        first_ar = min(a[0] for a in axi.ar)
        last_r = max(r[0] for r in axi.r)
        beats = len(axi.r)
        ratio = beats / (last_r - first_ar + 1)
        print(f"DMA read throughput: {beats} R beats in {last_r - first_ar + 1} cycles "
              f"= {100 * ratio:.1f}% (target {100 * TARGET:.0f}%)")
        self.logger.info(f"DMA read throughput {100 * ratio:.1f}%, {beats} beats, "
                         f"RREADY low in {axi.rready_low} cycles")
        if ratio < TARGET:
            self.sb.error(f"DMA read throughput {100 * ratio:.1f}% below {100 * TARGET:.0f}%")
