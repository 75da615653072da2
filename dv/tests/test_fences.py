"""Fences: a FENCE descriptor and the FENCE header flag order commands.

One job: a slow read on DMA0, a FENCE descriptor, then DMA1 writes the
block back; a read on DMA2 and a fenced (header flag) write on DMA3 of the
same data; a fenced MATMUL on operands loaded on three channels and a fenced
result write. Missing fences show as stale data. The memory image and the
completion record are checked against the model.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_FENCES = 0xFE7C


@pyuvm.test()
class TestFences(NhBaseTest):
    """FENCE descriptors and header fences order DMA and array commands."""

    SEED = SEED_FENCES
    # Register clock period drawn from the seed, AXI4-Lite back-pressure.
    CLOCK_RATIO = None
    REG_STALL = 0.2
    CYCLE_LIMIT = 150_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(60, 120), wr_lat=(10, 40), r_stall=0.2)

    async def body(self):
        job = 9
        nbytes = 20 * self.cfg.beat_bytes + 3
        src = self.builder.put(self.fill_random(nbytes), offset=2)
        dst1 = self.builder.alloc(nbytes, offset=5)
        dst2 = self.builder.alloc(nbytes, offset=7)
        s_a, s_b = 0x000, 0x800
        body = [
            D.dma(job, 0, "rd", src, s_a, nbytes),
            D.fence(job),
            D.dma(job, 1, "wr", dst1, s_a, nbytes),
            D.dma(job, 2, "rd", dst1, s_b, nbytes, fence=True),
            D.dma(job, 3, "wr", dst2, s_b, nbytes, fence=True),
        ]
        case = NhArrayCase("matmul", self.rng,
                           NhArrayCase.random_params("matmul", self.rng, self.cfg))
        case.place(self.builder, 0x1000, self.cfg.spad_bytes)
        body += case.descriptors(job, chans=(1, 2, 0), out_chan=1)
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(rec, job, D.ST_OK)
        self.check_memory()
        self.sb.expect(self.mem.read_bytes(dst2, nbytes) == self.mem.read_bytes(src, nbytes),
                       "the fenced copy differs from the source")
        self.check_case_onnx(job, case)
        await self.check_ring_regs()
        self.logger.info(case.describe())
