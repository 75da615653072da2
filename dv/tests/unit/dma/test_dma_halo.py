"""Halo padding (Descriptors, DMA, DIR 0): destination tiles with every
combination of zero and nonzero top, bottom, left and right margins, odd
widths and unaligned scratchpad addresses, one and two planes, random pad
bytes. Pad bytes must hold PAD_BYTE and data rows land at PAD_TOP rows and
PAD_LEFT bytes into the tile, as the reference model computes; bytes
around the tile stay untouched."""

import pyuvm

from dma_base_test import DmaBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_HALO = 0x4A10


@pyuvm.test()
class TestDmaHalo(DmaBaseTest):
    """Halo shapes against the model, including untouched neighbours."""

    SEED = SEED_HALO

    async def body(self):
        beat = self.p.beat
        descs = []
        regions = []
        for k in range(32):
            top = (k & 1) * int(self.rng.integers(1, 4))
            bottom = ((k >> 1) & 1) * int(self.rng.integers(1, 4))
            left = ((k >> 2) & 1) * int(self.rng.integers(1, beat + 3))
            right = ((k >> 3) & 1) * int(self.rng.integers(1, beat + 3))
            planes = 1 + ((k >> 4) & 1)
            rb = int(self.rng.integers(1, 3 * beat))
            rows = int(self.rng.integers(1, 5))
            width = left + rb + right
            spad_rs = width + int(self.rng.integers(0, 9))
            spad_ps = spad_rs * (top + rows + bottom) + int(self.rng.integers(0, 9))
            mem_rs = rb + int(self.rng.integers(0, 2 * beat))
            mem = self.mem_alloc(mem_rs * rows * planes + 64) + int(self.rng.integers(0, beat))
            span = spad_ps * planes + 32
            spad = self.spad_alloc(span + 32, 8) + int(self.rng.integers(0, 16))
            regions.append((spad - 16, spad + span))
            descs.append(D.dma(0x30 + k % 4, k % 4, D.DIR_RD, mem, spad, rb, rows=rows,
                               planes=planes, mem_rs=mem_rs, mem_ps=mem_rs * rows,
                               spad_rs=spad_rs, spad_ps=spad_ps, pad=(top, bottom, left, right),
                               pad_byte=int(self.rng.integers(0, 256)),
                               max_len=int(self.rng.integers(0, 8))))
        # Random neighbours, so that a stray pad or data byte shows.
        for lo, hi in regions:
            await self.spad_fill(lo, hi)
        for desc in descs:
            self.submit(desc)
        await self.wait_done()
        self.sb.spad_regions.extend(regions)
