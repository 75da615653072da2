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

Part two, DESC at log severity, further forms of the rule: the failed
waiter has SIG_EN and a fenced write waits on its signal (the write runs);
the signaller is on the waiter's own DMA channel right behind it (in order
per engine) with 14 NOPs after it; nothing signals the waiter and the next
job's 14 descriptors behind its JOB_END fill the queue (that job completes
OK, the waiter's record has DESC_ERR); a NOP waiting outside a job with 14
NOPs behind it (the queue not full) does not wait, since a descriptor
outside a job takes no semaphore: the NOP and the NOPs behind it complete
with DESC_ERR at once (capture naming the waiting NOP); then a JOB_BEGIN
with a static error (reserved header bit 28), a NOP waiting on semaphore 3,
12 NOPs and a JOB_END (the queue not full either): the JOB_BEGIN starts no
job and leaves the fetch at the job boundary, so the waiting NOP is outside
a job and does not wait, and all fifteen complete with DESC_ERR at once
(capture naming the JOB_BEGIN); a following copy job completes.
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
# The reserved header bit of the failed JOB_BEGIN of form_outside_job.
HDR_RESERVED_BIT = 28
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
        await self.part_distances()
        await self.part_forms()

    async def part_distances(self):
        """The defect's input at distances 15, 16 and 24."""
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

    async def run_form(self, descs, what, recs):
        """Submit one input of part two, wait (bounded) for ring 0 and check
        memory, the records ``recs`` [(address, job)] with the model's
        status, the ring registers and the fault record."""
        await self.clear_faults()
        await self.submit(0, descs)
        self.logger.info(what)
        await self.wait_ring(0, limit=RETIRE_LIMIT)
        await self.wait_status_idle(limit=RETIRE_LIMIT)
        await self.wait_quiet(16)
        self.check_memory(f"memory after {what}")
        for rec, job in recs:
            exp = next((r.status for r in self.model.records if r.addr == rec), None)
            self.sb.expect(exp is not None, f"{what}: the model wrote no record for job {job:#x}")
            if exp is not None:
                self.check_record(rec, job, exp)
        await self.check_ring_regs()
        return await self.check_fault_record(f"fault record of {what}")

    def expect_capture(self, got, job, addr, what):
        self.sb.expect(got["valid"] == 1 and got["src"] == D.FLT_DESC and got["job"] == job
                       and got["info"] == addr,
                       f"{what}: capture {got}, expected DESC of job {job:#x} at {addr:#x}")

    async def part_forms(self):
        """Part two, DESC at log severity: a failed waiter's signal; a
        signaller of the waiter's own issue class; the window filled by the
        next job behind a JOB_END; a waiter outside a job with room left in
        the window (it does not wait)."""
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.SEV0_RESET, D.FLT_DESC, D.SEV_LOG))
        await self.form_waiter_signals()
        await self.form_same_class()
        await self.form_next_job()
        await self.form_outside_job()

    async def form_waiter_signals(self):
        """The failed waiter signals semaphore 8 at its completion; a fenced
        write waits on 8 and finds the signalling read's data."""
        ring0 = self.builder.rings[0]
        what = "a failed waiter with SIG_EN"
        job = 0x50
        data = self.fill_random(NBYTES)
        src = self.builder.put(data)
        dst = self.builder.put(self.fill_random(NBYTES), offset=3)
        out = self.builder.alloc(NBYTES, offset=5)
        rec = self.builder.rec_alloc()
        waiter = ring0.slot_addr(ring0.prod + 1)
        body = [D.dma(job, 0, "wr", dst, SPAD_ADDR, NBYTES, wait=SEM, signal=SEM + 1)]
        body += [D.nop(job) for _ in range(15)]
        body += [D.dma(job, 1, "rd", src, SPAD_ADDR, NBYTES, signal=SEM),
                 D.dma(job, 2, "wr", out, SPAD_ADDR, NBYTES, wait=SEM + 1, fence=True)]
        descs = [D.job_begin(job)] + body + [D.job_end(job, rec)]
        got = await self.run_form(descs, what, [(rec, job)])
        self.expect_capture(got, job, waiter, what)
        self.sb.expect(self.mem.read_bytes(out, NBYTES) == bytes(data),
                       f"{what}: the write waiting on its signal did not copy the read's data")

    async def form_same_class(self):
        """The signaller is on the waiter's own channel (in order per
        engine), one descriptor behind it: 14 NOPs fill the queue."""
        ring0 = self.builder.rings[0]
        what = "a signaller of the waiter's issue class"
        job = 0x51
        src = self.builder.put(self.fill_random(NBYTES))
        dst = self.builder.put(self.fill_random(NBYTES), offset=2)
        rec = self.builder.rec_alloc()
        waiter = ring0.slot_addr(ring0.prod + 1)
        body = [D.dma(job, 0, "wr", dst, SPAD_ADDR, NBYTES, wait=SEM),
                D.dma(job, 0, "rd", src, SPAD_ADDR, NBYTES, signal=SEM)]
        body += [D.nop(job) for _ in range(14)]
        descs = [D.job_begin(job)] + body + [D.job_end(job, rec)]
        got = await self.run_form(descs, what, [(rec, job)])
        self.expect_capture(got, job, waiter, what)

    async def form_next_job(self):
        """Nothing signals the waiter; behind its JOB_END the next job's 14
        descriptors (which wait for that JOB_END) fill the queue."""
        ring0 = self.builder.rings[0]
        what = "the window filled by the next job"
        job = 0x52
        dst = self.builder.put(self.fill_random(NBYTES), offset=1)
        rec = self.builder.rec_alloc()
        waiter = ring0.slot_addr(ring0.prod + 1)
        descs = [D.job_begin(job), D.dma(job, 0, "wr", dst, SPAD_ADDR, NBYTES, wait=SEM),
                 D.job_end(job, rec)]
        copy, rec2, _ = self.copy_job(job + 1, NBYTES)
        copy = copy[:2] + [D.nop(job + 1) for _ in range(14 - len(copy))] + copy[2:]
        got = await self.run_form(descs + copy, what, [(rec, job), (rec2, job + 1)])
        self.expect_capture(got, job, waiter, what)

    async def form_outside_job(self):
        """A NOP waiting on semaphore 3 outside a job with 14 NOPs behind it:
        the window has room, but a descriptor outside a job takes no
        semaphore, so the fifteen complete with DESC_ERR at once (capture
        naming the waiting NOP, ring 0 past them). The same behind a
        JOB_BEGIN with a static error (it starts no job), with its JOB_END
        behind the NOPs. A copy job then runs."""
        ring0 = self.builder.rings[0]
        what = "a waiter outside a job"
        job = 0x54
        start = ring0.prod
        waiter = ring0.slot_addr(start)
        descs = [D.nop(job, wait=3)] + [D.nop(job) for _ in range(14)]
        got = await self.run_form(descs, what, [])
        cons, _ = await self.ring_state(0)
        self.sb.expect(cons == (start + 15) % ring0.size and not self.model.hung,
                       f"{what}: RING_CONS {cons} (waiter at {start}), model hung "
                       f"{self.model.hung}")
        self.expect_capture(got, job, waiter, what)
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        exp = self.model.reg_read(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        self.sb.expect(count == exp, f"DESC count {count}, model {exp}")

        what = "a waiter behind a failed JOB_BEGIN"
        start = ring0.prod
        failed = D.words_of(D.job_begin(job))
        failed[0] |= 1 << HDR_RESERVED_BIT
        descs = [D.raw(failed), D.nop(job, wait=3)] + [D.nop(job) for _ in range(12)]
        descs.append(D.job_end(job, self.builder.rec_alloc(), irq=False))
        got = await self.run_form(descs, what, [])
        cons, _ = await self.ring_state(0)
        self.sb.expect(cons == (start + 15) % ring0.size and not self.model.hung,
                       f"{what}: RING_CONS {cons} (JOB_BEGIN at {start}), model hung "
                       f"{self.model.hung}")
        self.expect_capture(got, job, ring0.slot_addr(start), what)
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        exp = self.model.reg_read(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        self.sb.expect(count == exp, f"{what}: DESC count {count}, model {exp}")
        copy, rec, _ = self.copy_job(job + 1, NBYTES)
        await self.run_form(copy, f"{what}, then a copy job", [(rec, job + 1)])
