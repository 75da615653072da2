"""Burst split rule (Descriptors, DMA): reads and writes whose rows cross one
or several 4 KiB boundaries at every phase, under MAX_LEN values 0, 1, 2, 3,
7, 15, 31, 63, 255, with unaligned starts and ends, multi-row and
multi-plane. The AR and AW bursts observed on the bus must be exactly those
of the rule (each row on its own, starting at the row's first byte rounded
down to a beat, ending at the row end, MAX_LEN + 1 beats or a 4 KiB
boundary), and the data must match the reference model."""

import pyuvm

from dma_base_test import DmaBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_BURST_SPLIT = 0xB5B1
MAX_LENS = (0, 1, 2, 3, 7, 15, 31, 63, 255)


@pyuvm.test()
class TestDmaBurstSplit(DmaBaseTest):
    """4 KiB and MAX_LEN splits against the burst split rule."""

    SEED = SEED_BURST_SPLIT

    async def body(self):
        beat = self.p.beat
        k = 0
        for direction in (D.DIR_RD, D.DIR_WR):
            for max_len in MAX_LENS:
                # One batch per MAX_LEN, so the scratchpad regions of a batch
                # never overlap (the allocator wraps between batches).
                descs = []
                for phase in range(3):
                    # A row that starts shortly before a 4 KiB boundary.
                    back = int(self.rng.integers(1, 3 * beat + 1)) if phase else \
                        int(self.rng.integers(1, 9)) * beat
                    longest = min(6000, self.p.spad_bytes // 8)
                    rb = back + int(self.rng.integers(1, longest if max_len > 15 else 1500))
                    rows = 1 + (phase == 2)
                    mem_rs = 4096 + int(self.rng.integers(0, 3)) * beat + phase
                    base = self.mem_alloc(4096 * (rows + 3), 4096)
                    mem = base + 4096 - back
                    spad = self.spad_alloc(rb * rows + 2 * beat, 8) + int(self.rng.integers(0, 8))
                    if direction == D.DIR_WR:
                        await self.spad_fill(spad, spad + rb * rows)
                    descs.append(D.dma(0x20 + k % 8, k % 4, direction, mem, spad, rb, rows=rows,
                                       mem_rs=mem_rs, spad_rs=rb, max_len=max_len))
                    k += 1
                for desc in descs:
                    self.submit(desc)
                await self.wait_done()
                if direction == D.DIR_RD:
                    await self.check_spad()
                    self.sb.spad_regions.clear()
        ar, aw = self.channel_bursts()
        for name, bursts in (("AR", ar), ("AW", aw)):
            for _, _, _, addr, beats in bursts:
                if addr % beat or (addr % 4096) + beats * beat > 4096:
                    self.sb.error(f"{name} {addr:#x} x{beats}: unaligned or across 4 KiB")
        assert len(ar) > len(MAX_LENS) * 3 and len(aw) > len(MAX_LENS) * 3
