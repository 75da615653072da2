"""Wait distance: a waiter whose signal comes too far behind it in its ring.

Command processor unit page, "Semaphores", and descriptors, WAIT_EN: the
queue (16 entries, in both configurations) retires in ring order, so while a
command waits at most the 15 descriptors after it can be fetched; the
command that signals it must be older or among those 15. Otherwise, once
every queue entry is valid, nothing is in flight and nothing can be picked,
the waiting head completes with DESC_ERR without being issued, and a DESC
event names its descriptor address (RING_BASE + 64 * index).

Each job, on ring 0 of 64 entries with the deadline 0 and WDOG_LIMIT 0, is:
JOB_BEGIN (job 0xF5); a DMA on channel 0, DIR 1, scratchpad 0x100 to memory,
64 bytes, waiting on semaphore 7; NOPs; a DMA on channel 1, DIR 0, memory to
scratchpad 0x100, 64 bytes, signalling semaphore 7, at distance D from the
waiter (D - 1 NOPs between them); JOB_END with a record. D = 15 completes
with status OK and the copy in memory. D = 16 and 24 at the default
severity: the job aborts (no record, ring halted, capture DESC of job 0xF5
naming the waiting DMA, the waiter's destination untouched); at DESC log
severity: the job completes with record status DESC_ERR, the waiting DMA
moved nothing, the signalling DMA ran (a check job copies scratchpad 0x100
out). Every wait is bounded: a job that has not retired within
RETIRE_LIMIT cycles fails the test. Memory, records, ring registers and
fault records against the model.
"""

import pyuvm

from env.nh_base_test import NhBaseTest, with_sev
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_WAIT_DISTANCE = 0x3A17
JOB = 0xF5
SEM = 7
SPAD_ADDR = 0x100
NBYTES = 64
RING0_ENTRIES = 64
# Core cycles within which each job must have retired (a few short DMAs
# and NOPs; the command processor ends an unsatisfiable wait within a few
# cycles of the queue filling).
RETIRE_LIMIT = 20_000
# (distance, DESC severity) of each case, in the order run.
CASES = ((15, D.SEV_ABORT), (16, D.SEV_ABORT), (24, D.SEV_ABORT), (16, D.SEV_LOG),
         (24, D.SEV_LOG))


@pyuvm.test()
class TestWaitDistance(NhBaseTest):
    """A signal 15 descriptors after its waiter completes; 16 and 24 end
    the wait with DESC_ERR and a DESC event naming the waiter."""

    SEED = SEED_WAIT_DISTANCE
    CYCLE_LIMIT = 300_000
    RING_SIZES = (RING0_ENTRIES, 16)

    def distance_job(self, distance, src, dst, rec):
        body = [D.dma(JOB, 0, "wr", dst, SPAD_ADDR, NBYTES, wait=SEM)]
        body += [D.nop(JOB) for _ in range(distance - 1)]
        body += [D.dma(JOB, 1, "rd", src, SPAD_ADDR, NBYTES, signal=SEM)]
        body.append(D.job_end(JOB, rec))
        return [D.job_begin(JOB, deadline=0)] + body

    async def check_job(self, job, data, what):
        """A job that writes scratchpad SPAD_ADDR out to memory, which must
        then hold ``data`` (what the signalling DMA read)."""
        dst = self.builder.alloc(NBYTES)
        descs, rec = self.builder.job(job, [D.dma(job, 2, "wr", dst, SPAD_ADDR, NBYTES)])
        await self.submit(0, descs)
        await self.wait_ring(0, limit=RETIRE_LIMIT)
        await self.wait_quiet(16)
        self.check_record(rec, job, D.ST_OK)
        self.check_memory(f"memory after the check job of {what}")
        self.sb.expect(self.mem.read_bytes(dst, NBYTES) == bytes(data),
                       f"{what}: scratchpad {SPAD_ADDR:#x} does not hold what the signalling "
                       "DMA read")

    async def body(self):
        await self.reg_wr(D.REG_WDOG_LIMIT, 0)
        ring0 = self.builder.rings[0]
        for n, (distance, sev) in enumerate(CASES):
            what = (f"distance {distance}, DESC "
                    f"{'log' if sev == D.SEV_LOG else 'abort'} severity")
            await self.clear_faults()
            await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.SEV0_RESET, D.FLT_DESC, sev))
            data = self.fill_random(NBYTES)
            src = self.builder.put(data, offset=int(self.rng.integers(0, 8)))
            fill = self.fill_random(NBYTES)
            dst = self.builder.put(fill, offset=int(self.rng.integers(0, 8)))
            rec = self.builder.rec_alloc()
            self.builder.records.append((rec, JOB, 0))
            waiter = ring0.slot_addr(ring0.prod + 1)
            await self.submit(0, self.distance_job(distance, src, dst, rec))
            self.logger.info(f"{what}: waiter at {waiter:#x}")
            cons, state = await self.wait_ring(0, limit=RETIRE_LIMIT)
            await self.wait_status_idle(limit=RETIRE_LIMIT)
            await self.wait_quiet(16)
            self.check_memory(f"memory after {what}")
            got = await self.check_fault_record(f"fault record of {what}")
            await self.check_ring_regs()
            out = self.mem.read_bytes(dst, NBYTES)
            if distance <= 15:
                self.check_record(rec, JOB, D.ST_OK)
                self.sb.expect(got["valid"] == 0, f"{what}: a fault was recorded: {got}")
                self.sb.expect(out == bytes(data), f"{what}: the waiting DMA did not copy "
                               "the signalled data")
                continue
            self.sb.expect(got["valid"] == 1 and got["src"] == D.FLT_DESC and got["job"] == JOB
                           and got["info"] == waiter,
                           f"{what}: capture {got}, expected DESC of job {JOB:#x} naming the "
                           f"waiting DMA at {waiter:#x}")
            self.sb.expect(out == bytes(fill), f"{what}: the waiting DMA wrote its destination")
            if sev == D.SEV_ABORT:
                self.sb.expect(state == D.RING_ST_HALTED, f"{what}: ring 0 state {state}, "
                               "not halted")
                self.sb.expect(self.record_write(rec) is None, f"{what}: the aborted job wrote "
                               "its record")
                await self.restart_ring(0)
                continue
            self.check_record(rec, JOB, D.ST_DESC_ERR)
            await self.check_job(0x40 + n, data, what)
        await self.check_ring_regs()
