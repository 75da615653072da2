"""Semaphore chains between DMA channels and array commands.

One job: a slow read on DMA0 signals semaphore 1; DMA1 waits on it and writes
the block back to memory, signalling 2; DMA2 waits on 2 and reads that memory
again, signalling 3; DMA3 waits on 3 and writes it out. Without the waits the
channels would race and read stale data. A second part loads matmul operands
on three channels that all signal one counting semaphore (4); three NOPs each
take one count, the last one signals 5, on which the MATMUL waits (NOPs are
CTRL commands and do not order the ARRAY engine by themselves); the MATMUL
signals 6, on which the result DMA waits. Everything is checked against the
model, and the matmul result against onnxruntime.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_SEMAPHORES = 0x5E3A


@pyuvm.test()
class TestSemaphores(NhBaseTest):
    """Waits and signals order DMA channels and the array."""

    SEED = SEED_SEMAPHORES
    # Register clock period drawn from the seed, AXI4-Lite back-pressure.
    CLOCK_RATIO = None
    REG_STALL = 0.2
    CYCLE_LIMIT = 150_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        # Long read latency makes the first transfer slow, so a missing wait
        # shows as stale data.
        return NhMemConfig(rd_lat=(60, 120), wr_lat=(10, 40), r_stall=0.2)

    async def body(self):
        job = 7
        nbytes = 24 * self.cfg.beat_bytes + 5
        src = self.builder.put(self.fill_random(nbytes), offset=3)
        mid = self.builder.alloc(nbytes, offset=1)
        dst = self.builder.alloc(nbytes, offset=6)
        s_a, s_b = 0x000, 0x800
        body = [
            D.dma(job, 0, "rd", src, s_a, nbytes, signal=1),
            D.dma(job, 1, "wr", mid, s_a, nbytes, wait=1, signal=2),
            D.dma(job, 2, "rd", mid, s_b, nbytes, wait=2, signal=3),
            D.dma(job, 3, "wr", dst, s_b, nbytes, wait=3),
        ]
        case = NhArrayCase("matmul", self.rng,
                           NhArrayCase.random_params("matmul", self.rng, self.cfg))
        case.place(self.builder, 0x1000, self.cfg.spad_bytes)
        # The case's loads (each signalling 4) and its result DMA (waiting on
        # 6); the NOPs and the ARRAY command in between are built here: the
        # third NOP can issue only after the first two (CTRL issues in order),
        # so its signal of 5 means all three loads have completed.
        n_loads = len(case.loads)
        chain = case.descriptors(job, chans=(2, 0, 1), out_chan=3, sems=(4, 6))
        body += chain[:n_loads]
        body += [D.nop(job, wait=4) for _ in range(n_loads - 1)]
        body += [D.nop(job, wait=4, signal=5)]
        body += [case.array_descriptor(job, wait=5, signal=6), chain[-1]]
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(rec, job, D.ST_OK)
        self.check_memory()
        self.sb.expect(self.mem.read_bytes(dst, nbytes) == self.mem.read_bytes(src, nbytes),
                       "the chained copy differs from the source")
        self.check_case_onnx(job, case)
        await self.check_ring_regs()
        self.logger.info(case.describe())
