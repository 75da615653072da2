"""One job through ring 0: JOB_BEGIN, DMA in, DMA out, JOB_END.

The DMA reads an unaligned block from memory into the scratchpad and writes
it back to another unaligned memory address. Checks the completion record
(job id, status), irq_done and its W1C clear, RING_CONS and RING_STATE, and
the whole memory image against the model.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_SINGLE_JOB = 0x51A1


@pyuvm.test()
class TestSingleJob(NhBaseTest):
    """JOB_BEGIN, DMA in, DMA out, JOB_END with its record and irq_done."""

    SEED = SEED_SINGLE_JOB
    # Register clock period drawn from the seed, AXI4-Lite back-pressure.
    CLOCK_RATIO = None
    REG_STALL = 0.2
    CYCLE_LIMIT = 50_000

    def mem_config(self):
        return NhMemConfig(ar_stall=0.1, r_stall=0.1, aw_stall=0.1, w_stall=0.1, b_stall=0.1)

    async def body(self):
        job = 0x2A
        nbytes = 3 * self.cfg.beat_bytes * 8 + 13
        src = self.builder.put(self.fill_random(nbytes), offset=5)
        dst = self.builder.alloc(nbytes + 64, offset=3)
        spad = 0x108
        body = [
            D.dma(job, 0, "rd", src, spad, nbytes),
            D.dma(job, 1, "wr", dst, spad, nbytes, fence=True),
        ]
        descs, rec = self.builder.job(job, body, irq=True)
        await self.submit(0, descs)
        await self.env.irq.wait_level("irq_done", 1)
        cons, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(rec, job, D.ST_OK)
        self.check_memory()
        self.sb.expect(self.mem.read_bytes(dst, nbytes) == self.mem.read_bytes(src, nbytes),
                       "destination differs from the source block")
        await self.check_ring_regs()
        self.sb.expect(state == D.RING_ST_IDLE, f"ring 0 state {state} after the job")
        irq = await self.regs.rd(D.REG_IRQ_STATUS)
        self.sb.expect(irq == 0x1, f"IRQ_STATUS {irq:#x}, expected done only")
        await self.clear_irq()
        await self.cycles(16)
        self.sb.expect(int(self.dut.irq_done.value) == 0, "irq_done still high after W1C")
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
        status = await self.regs.rd(D.REG_STATUS)
        self.sb.expect(status & 0x2 == 0 and status >> 16 & 1 == 0,
                       f"STATUS {status:#x}: busy or job active after the job")
