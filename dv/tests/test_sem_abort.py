"""A job that waits on a semaphore nothing signals, ended by a software abort;
semaphores start from zero in the next job.

Job one loads a block, signals semaphore 4 twice (two NOPs) and then has a
DMA write that waits on semaphore 3, which no command signals: the job
stays active with no completion record and the ring running (the model
agrees that the job is hung). CTRL.abort ends it: SW_ABORT capture with the
job id against the model, ring 0 halted with RING_CONS = RING_PROD, engines
idle, the waiting write never issued (its destination untouched). After the
restart, job two puts a DMA write that waits on semaphore 4 ahead of the
DMA read that signals it, on another channel: a count left over from job
one would let the write run first and store stale scratchpad data, so the
memory image against the model shows that the semaphores were cleared.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_SEM_ABORT = 0x5EAB
# Core cycles the hung job is watched before the abort.
HANG_CYCLES = 3000


@pyuvm.test()
class TestSemAbort(NhBaseTest):
    """Abort of a job hung on a semaphore; semaphores cleared afterwards."""

    SEED = SEED_SEM_ABORT
    # Register clock period drawn from the seed, AXI4-Lite back-pressure.
    CLOCK_RATIO = None
    REG_STALL = 0.2
    CYCLE_LIMIT = 100_000

    def mem_config(self):
        # Slow reads, so that job two's write would overtake its read.
        return NhMemConfig(rd_lat=(80, 120), wr_lat=(5, 20))

    async def body(self):
        beat = self.cfg.beat_bytes
        nbytes = 6 * beat + 3
        spad = 0x400
        # Job one: hangs on semaphore 3.
        job = 0x71
        src = self.builder.put(self.fill_random(nbytes), offset=1)
        dst = self.builder.alloc(nbytes, offset=2)
        body = [
            D.dma(job, 0, "rd", src, spad, nbytes, fence=True),
            D.nop(job, signal=4),
            D.nop(job, signal=4),
            D.dma(job, 1, "wr", dst, spad, nbytes, wait=3),
        ]
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        await self.cycles(HANG_CYCLES)
        self.sb.expect(self.model.hung, "the model does not see job one as hung")
        status = await self.regs.rd(D.REG_STATUS)
        self.sb.expect(status >> 16 & 1 and status >> 8 & 0xFF == job,
                       f"STATUS {status:#x}: job {job:#x} not active while it waits")
        cons, state = await self.ring_state(0)
        self.sb.expect(state == D.RING_ST_RUNNING, f"ring 0 state {state} while the job waits")
        self.sb.expect(self.record_write(rec) is None, "the hung job wrote its record")
        self.sb.expect(self.env.irq.level["irq_fault"] == 0, "irq_fault while the job waits")

        await self.reg_wr(D.REG_CTRL, 0x3)
        cons, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the abort")
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        await self.check_fault_record("fault record after the abort")
        await self.check_ring_regs()
        self.sb.expect(self.mem.read_bytes(dst, nbytes) == bytes(nbytes),
                       "the write waiting on semaphore 3 stored data")
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       "the aborted job wrote its record")
        self.check_memory("memory after the abort")

        # Job two: the write waits on 4, the read that signals 4 comes after.
        await self.clear_faults()
        await self.restart_ring(0)
        job = 0x72
        src2 = self.builder.put(self.fill_random(nbytes), offset=5)
        dst2 = self.builder.alloc(nbytes, offset=3)
        body = [
            D.dma(job, 2, "wr", dst2, spad, nbytes, wait=4),
            D.dma(job, 3, "rd", src2, spad, nbytes, signal=4),
        ]
        descs, rec2 = self.builder.job(job, body)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec2, job, D.ST_OK)
        self.check_memory("memory after job two")
        self.sb.expect(self.mem.read_bytes(dst2, nbytes) == self.mem.read_bytes(src2, nbytes),
                       "job two's write ran before its read: a semaphore count survived")
        await self.check_ring_regs()
