"""AXI SLVERR and DECERR responses during jobs.

Four cases, each with its own error region in the memory agent and the
model: SLVERR on a DMA read burst (DMA_RD), DECERR on a DMA write burst
(DMA_WR), SLVERR on a descriptor fetch (FETCH) and DECERR on the completion
record write (CPL_WRITE). Each fault aborts its job (default severities):
the first-error capture (source, job, burst address where the specification
fixes it) and the fault status must match the model, the ring halts, the
engines return to idle, no data of a failed read burst is used, and a clean
job completes after the restart.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_AXI_ERR = 0xAE55


@pyuvm.test()
class TestAxiErrors(NhBaseTest):
    """SLVERR and DECERR on reads, writes, fetches and records."""

    SEED = SEED_AXI_ERR
    CYCLE_LIMIT = 300_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(5, 30), wr_lat=(5, 30), r_stall=0.1, b_stall=0.1)

    async def settle(self, ring, what):
        cons, state = await self.wait_ring(ring)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state == D.RING_ST_HALTED, f"{what}: ring {ring} state {state}, the "
                       "aborted job should halt it")
        await self.check_fault_record(f"{what}: fault record")
        await self.check_ring_regs()
        self.check_memory(f"{what}: memory")
        await self.clear_faults()
        await self.restart_ring(ring)

    async def clean_job(self, job, ring=0):
        descs, rec, _ = self.copy_job(job, 6 * self.cfg.beat_bytes, ring=ring)
        await self.submit(ring, descs)
        await self.wait_ring(ring)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec, job, D.ST_OK)

    async def body(self):
        beat = self.cfg.beat_bytes
        # SLVERR on the third read burst of a DMA.
        job = 0x51
        nbytes = 16 * beat
        src = self.builder.put(self.fill_random(nbytes), offset=0)
        err = src + 8 * beat
        self.inject_axi_error(err, err + 1, "slverr", "read")
        dst = self.builder.alloc(nbytes)
        descs, _ = self.builder.job(job, [
            D.dma(job, 1, "rd", src, 0x200, nbytes, max_len=3),
            D.dma(job, 2, "wr", dst, 0x200, nbytes, fence=True),
        ])  # yapf: disable
        await self.submit(0, descs)
        await self.settle(0, "read SLVERR")
        await self.clean_job(0x52)

        # DECERR on a DMA write burst.
        job = 0x53
        src = self.builder.put(self.fill_random(nbytes))
        dst = self.builder.alloc(nbytes)
        self.inject_axi_error(dst + 4 * beat, dst + 4 * beat + 1, "decerr", "write")
        descs, _ = self.builder.job(job, [
            D.dma(job, 0, "rd", src, 0x400, nbytes),
            D.dma(job, 3, "wr", dst, 0x400, nbytes, fence=True, max_len=1),
        ])  # yapf: disable
        await self.submit(0, descs)
        await self.settle(0, "write DECERR")
        await self.clean_job(0x54)

        # SLVERR on a descriptor fetch inside a ring-1 job: the seventh
        # descriptor after JOB_BEGIN, so that the descriptors fetched with it
        # in one burst are inside the job too, whatever the burst grouping.
        job = 0x55
        ring1 = self.builder.rings[1]
        slot = ring1.slot_addr(ring1.prod + 7)
        self.inject_axi_error(slot, slot + D.DESC_BYTES, "slverr", "read")
        src = self.builder.put(self.fill_random(8 * beat))
        body = [D.dma(job, i % 4, "rd", src + i * beat, 0x800 + i * 64, beat) for i in range(8)]
        descs, _ = self.builder.job(job, body, ring=1)
        await self.submit(1, descs)
        await self.settle(1, "fetch SLVERR")
        # The abort discarded the job (RING_CONS = RING_PROD); remove the error
        # before the ring reuses the slot.
        self.mem_cfg.errors.clear()
        self.model.clear_axi_errors()
        await self.clean_job(0x56, ring=1)

        # DECERR on the completion-record write.
        job = 0x57
        rec = self.builder.rec_alloc()
        self.inject_axi_error(rec, rec + D.REC_BYTES, "decerr", "write")
        src = self.builder.put(self.fill_random(4 * beat))
        descs, _ = self.builder.job(job, [D.dma(job, 0, "rd", src, 0x600, 4 * beat)],
                                    rec_addr=rec)
        await self.submit(0, descs)
        await self.settle(0, "record DECERR")
        self.mem_cfg.errors.clear()
        self.model.clear_axi_errors()
        await self.clean_job(0x58)
        self.check_memory("memory at the end")
