"""Four channels at once: each channel takes a queue of random descriptors
(memory to scratchpad with and without halo, scratchpad to memory,
scratchpad to scratchpad; random sizes, strides, alignments and MAX_LEN) on
regions no other channel touches, against a memory with random latency,
reordering, interleaving and stalls on every channel. Completions come in
order per channel with OK; memory and scratchpad match the model; the AR
and AW bursts are those of the burst split rule."""

import pyuvm

from dma_base_test import DmaBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_FOUR_CHANNELS = 0x4C4


@pyuvm.test()
class TestDmaFourChannels(DmaBaseTest):
    """Random descriptors on all four channels concurrently."""

    SEED = SEED_FOUR_CHANNELS
    PER_CHANNEL = 10

    async def body(self):
        beat = self.p.beat
        rng = self.rng
        descs = []
        budget = self.p.spad_bytes // (4 * self.PER_CHANNEL) - 64
        for n in range(self.PER_CHANNEL):
            for ch in range(4):
                direction = int(rng.choice([D.DIR_RD, D.DIR_RD, D.DIR_WR, D.DIR_S2S]))
                rb = int(rng.integers(1, min(6 * beat, budget // 2)))
                rows = int(rng.integers(1, 4))
                planes = int(rng.integers(1, 3))
                pad = (0, 0, 0, 0)
                if direction == D.DIR_RD and rng.random() < 0.4:
                    pad = tuple(int(v) for v in rng.integers(0, 3, size=4))
                width = pad[2] + rb + pad[3]
                spad_rs = width + int(rng.integers(0, 8))
                prow = pad[0] + rows + pad[1]
                spad_ps = spad_rs * prow + int(rng.integers(0, 8))
                while spad_ps * planes > budget:
                    planes, rows = 1, 1
                    prow = pad[0] + 1 + pad[1]
                    rb = max(1, rb // 2)
                    width = pad[2] + rb + pad[3]
                    spad_rs = width
                    spad_ps = spad_rs * prow
                mem_rs = rb + int(rng.integers(0, 3 * beat))
                mem_ps = mem_rs * rows + int(rng.integers(0, beat))
                spad = self.spad_alloc(spad_ps * planes + 16, 8) + int(rng.integers(0, 8))
                if direction == D.DIR_S2S:
                    src = self.spad_alloc(mem_ps * planes + 16, 8) + int(rng.integers(0, 8))
                    await self.spad_fill(src, src + mem_ps * planes)
                    mem = src
                else:
                    mem = self.mem_alloc(mem_ps * planes + 64) + int(rng.integers(0, beat))
                if direction == D.DIR_WR:
                    await self.spad_fill(spad, spad + spad_ps * planes)
                descs.append(D.dma(0xB0 + ch, ch, direction, mem, spad, rb, rows=rows,
                                   planes=planes, mem_rs=mem_rs, mem_ps=mem_ps, spad_rs=spad_rs,
                                   spad_ps=spad_ps, pad=pad, pad_byte=int(rng.integers(0, 256)),
                                   max_len=int(rng.choice([0, 1, 3, 7, 255]))))
        for desc in descs:
            self.submit(desc)
        await self.wait_done()
        done = [len(c) for c in self.env.eng.completions]
        if done != [self.PER_CHANNEL] * 4:
            self.sb.error(f"completions per channel {done}")
