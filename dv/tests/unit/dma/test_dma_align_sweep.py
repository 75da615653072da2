"""Alignment sweep, both directions (memory to scratchpad and back): for every
byte offset within a beat, one transfer starting at that memory offset, one
ending at it, one starting at that scratchpad offset and one ending at it,
with random lengths and the other side's offset random; then multi-row,
multi-plane transfers with unaligned strides. The four channels share the
work; the memory agent reorders, interleaves and stalls every channel.
Expected memory and scratchpad contents come from the reference model."""

import pyuvm

from dma_base_test import DmaBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_ALIGN_SWEEP = 0xA11C


@pyuvm.test()
class TestDmaAlignSweep(DmaBaseTest):
    """Every start and end byte offset on both sides, both directions."""

    SEED = SEED_ALIGN_SWEEP

    def shapes(self):
        beat = self.p.beat
        out = []
        for i in range(beat):
            for kind in range(4):
                length = int(self.rng.integers(1, 3 * beat))
                m_off = int(self.rng.integers(0, beat))
                s_off = int(self.rng.integers(0, beat))
                if kind == 0:
                    m_off = i
                elif kind == 1:
                    length = ((i - m_off) % beat) or beat
                    length += beat * int(self.rng.integers(0, 3))
                elif kind == 2:
                    s_off = i
                else:
                    length = ((i - s_off) % beat) or beat
                    length += beat * int(self.rng.integers(0, 3))
                out.append(dict(length=length, m_off=m_off, s_off=s_off, rows=1, planes=1))
        for _ in range(12):
            out.append(dict(length=int(self.rng.integers(1, 4 * beat)),
                            m_off=int(self.rng.integers(0, beat)),
                            s_off=int(self.rng.integers(0, beat)),
                            rows=int(self.rng.integers(2, 5)), planes=int(self.rng.integers(1, 3))))
        return out

    async def run_dir(self, direction, job):
        beat = self.p.beat
        descs = []
        shapes = self.shapes()
        for k, s in enumerate(shapes):
            rb = s["length"]
            mem_rs = rb + int(self.rng.integers(0, 2 * beat))
            spad_rs = rb + int(self.rng.integers(0, beat))
            mem_ps = mem_rs * s["rows"] + int(self.rng.integers(0, beat))
            spad_ps = spad_rs * s["rows"] + int(self.rng.integers(0, 8))
            mem = self.mem_alloc(mem_ps * s["planes"] + beat, 64) + s["m_off"]
            spad = self.spad_alloc(spad_ps * s["planes"] + beat, beat) + s["s_off"]
            if direction == D.DIR_WR:
                await self.spad_fill(spad, spad + spad_ps * s["planes"])
            descs.append(D.dma(job, k % 4, direction, mem, spad, rb, rows=s["rows"],
                               planes=s["planes"], mem_rs=mem_rs, mem_ps=mem_ps,
                               spad_rs=spad_rs, spad_ps=spad_ps,
                               max_len=int(self.rng.integers(0, 16))))
        for desc in descs:
            self.submit(desc)
        await self.wait_done()

    async def body(self):
        await self.run_dir(D.DIR_RD, 0x11)
        await self.check_spad()
        self.sb.spad_regions.clear()
        await self.run_dir(D.DIR_WR, 0x12)
