"""Scratchpad to scratchpad (DIR 2): single rows and 3-D shapes at every
source and destination byte offset class, strides that are not multiples of
8, and a transfer whose source and destination wrap at the end of the
scratchpad. No AXI traffic may appear; the scratchpad must match the model."""

import pyuvm

from dma_base_test import DmaBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_S2S = 0x5252


@pyuvm.test()
class TestDmaS2s(DmaBaseTest):
    """DIR 2 shapes, alignments and wrap."""

    SEED = SEED_S2S
    CHECK_BURSTS = True

    async def body(self):
        beat = self.p.beat
        size = self.p.spad_bytes
        half = size // 2
        # Sources in the lower half, destinations in the upper half.
        await self.spad_fill(0, half)
        src_next = 0
        dst_next = half
        descs = []
        for k in range(2 * beat):
            rb = int(self.rng.integers(1, 3 * beat))
            rows = 1 if k < beat else int(self.rng.integers(2, 4))
            planes = 1 if k < beat else int(self.rng.integers(1, 3))
            src_rs = rb + int(self.rng.integers(0, 11))
            dst_rs = rb + int(self.rng.integers(0, 11))
            src = src_next + (k % beat)
            dst = dst_next + ((k * 7 + 3) % beat)
            src_ps = src_rs * rows + 5
            dst_ps = dst_rs * rows + 3
            src_next = src + src_ps * planes + beat
            dst_next = dst + dst_ps * planes + beat
            assert src_next < half and dst_next < size - 256, "scratchpad regions overflow"
            descs.append(D.dma(0x40, k % 4, D.DIR_S2S, src, dst, rb, rows=rows, planes=planes,
                               mem_rs=src_rs, mem_ps=src_ps, spad_rs=dst_rs, spad_ps=dst_ps))
        for desc in descs:
            self.submit(desc)
        await self.wait_done()
        # Wrap: source straddles the top of the scratchpad, destination too,
        # on regions no other transfer touches.
        await self.spad_fill(size - 96, size)
        await self.spad_fill(half - 96, half)
        self.submit(D.dma(0x41, 1, D.DIR_S2S, size - 40, half - 60, 100))
        await self.wait_done()
        self.submit(D.dma(0x41, 2, D.DIR_S2S, half - 80, size - 30, 70))
        await self.wait_done()
        self.sb.spad_regions.append((0, size))
        ar, aw = self.channel_bursts()
        if ar or aw:
            self.sb.error(f"scratchpad-to-scratchpad transfers issued {len(ar)} AR, {len(aw)} AW")
