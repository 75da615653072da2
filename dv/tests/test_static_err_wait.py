"""Descriptors with a static error take no semaphore.

Command processor unit page, "Semaphores" and "CTRL commands and jobs": a
descriptor with a nonzero static status is classed CTRL, completes in the
issue stage and takes no semaphore: it does not wait for WAIT_SEM, and with
SIG_EN it signals at its completion.

Part one, at the default severities: ring 0 holds JOB_BEGIN (job 0xF4,
WAIT_EN on semaphore 3, a static error), NOP and JOB_END, and nothing
signals semaphore 3. All three complete with DESC_ERR outside a job within
a bounded number of cycles: RING_CONS passes them, STATUS shows no job, no
record is written, the DESC count is three and the first-error capture
names the JOB_BEGIN's descriptor address (and job 0xF4); a copy job
afterwards completes. Part two, DESC at log severity: jobs each with one
static error carrying WAIT_EN on a semaphore that nothing signals (an
unknown opcode, reserved header bit 28 on a DMA, IRQ_EN on a NOP) between
a read and a fenced write; one where the error waits on the semaphore that
the read signals once, which the write behind it needs (the error must not
take the count); and one where the error also has SIG_EN and a later write
waits on that signal. Each record has status DESC_ERR, the copies are
correct. Part three, default severity: a NOP with IRQ_EN and WAIT_EN aborts
its job (ring halted, capture naming the NOP's descriptor address) instead
of waiting. Memory, records, ring registers, DESC counts and fault records
are compared with the model throughout.
"""

import pyuvm

from env.nh_base_test import NhBaseTest, with_sev
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_STATIC_ERR_WAIT = 0x57A7
# A semaphore that no command of these jobs signals.
SEM_NEVER = 3
# The semaphore that a job's read signals once and its write waits on.
SEM_READ = 5
# The semaphore that a failing descriptor signals.
SEM_ERROR_SIGNAL = 6
# Core cycles within which each ring must have retired what it was given
# (the jobs are a few short copies: a few thousand cycles at most).
RETIRE_LIMIT = 20_000
UNKNOWN_OPCODE = 0x7E
HDR_RESERVED_BIT = 28


def with_header_bit(desc, bit):
    words = D.words_of(desc)
    words[0] |= 1 << bit
    return D.raw(words)


@pyuvm.test()
class TestStaticErrWait(NhBaseTest):
    """Static errors with WAIT_EN complete without waiting; with SIG_EN they
    signal."""

    SEED = SEED_STATIC_ERR_WAIT
    CYCLE_LIMIT = 400_000

    async def desc_count(self, what):
        got = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        exp = self.model.reg_read(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        self.sb.expect(got == exp, f"{what}: DESC fault count {got}, model {exp}")

    async def run_ring0(self, descs, what):
        """Submit, wait (bounded) for ring 0, compare the memory image."""
        await self.submit(0, descs)
        self.logger.info(what)
        cons, state = await self.wait_ring(0, limit=RETIRE_LIMIT)
        await self.wait_quiet(16)
        self.check_memory(f"memory after {what}")
        return cons, state

    def copy_parts(self, job, nbytes):
        """(read, fenced write, source, destination, scratchpad address) of
        one copy through the scratchpad."""
        src = self.builder.put(self.fill_random(nbytes), offset=int(self.rng.integers(0, 8)))
        dst = self.builder.alloc(nbytes + 16, offset=int(self.rng.integers(0, 8)))
        spad = int(self.rng.integers(0, 64)) * 8
        rd = D.dma(job, 0, "rd", src, spad, nbytes, signal=SEM_READ)
        wr = D.dma(job, 1, "wr", dst, spad, nbytes, fence=True)
        return rd, wr, src, dst, spad

    def expect_copy(self, src, dst, nbytes, what):
        self.sb.expect(self.mem.read_bytes(dst, nbytes) == self.mem.read_bytes(src, nbytes),
                       f"{what}: the copy differs from its source")

    async def body(self):
        nbytes = 3 * self.cfg.beat_bytes + 5
        await self.part_boundary(nbytes)
        await self.part_log(nbytes)
        await self.part_abort(nbytes)

    async def part_boundary(self, nbytes):
        """Part one: the JOB_BEGIN with WAIT_EN, default severities."""
        ring0 = self.builder.rings[0]
        start = ring0.prod
        rec = self.builder.rec_alloc()
        before = bytes(self.mem.read_bytes(rec, D.REC_BYTES))
        descs = [D.job_begin(0xF4, wait=SEM_NEVER), D.nop(0xF4), D.job_end(0xF4, rec)]
        cons, state = await self.run_ring0(descs, "JOB_BEGIN with WAIT_EN, NOP, JOB_END")
        self.sb.expect(cons == (start + 3) % ring0.size and state == D.RING_ST_IDLE,
                       f"ring 0 at RING_CONS {cons}, state {state} after the three errors")
        status = await self.wait_status_idle(limit=RETIRE_LIMIT)
        self.sb.expect(not status >> 16 & 1, f"STATUS {status:#x}: a job is active")
        self.sb.expect(bytes(self.mem.read_bytes(rec, D.REC_BYTES)) == before,
                       "a completion record was written for job 0xF4")
        got = await self.check_fault_record("fault record of the JOB_BEGIN with WAIT_EN")
        self.sb.expect(got["src"] == D.FLT_DESC and got["job"] == 0xF4
                       and got["info"] == ring0.slot_addr(start),
                       f"capture {got}: not DESC of job 0xF4 at the JOB_BEGIN's address "
                       f"{ring0.slot_addr(start):#x}")
        await self.desc_count("after the JOB_BEGIN with WAIT_EN")
        await self.check_ring_regs()
        descs, rec, dst = self.copy_job(0x10, nbytes)
        await self.run_ring0(descs, "the copy job after them")
        self.check_record(rec, 0x10, D.ST_OK)

    async def part_log(self, nbytes):
        """Part two: DESC at log severity, static errors inside jobs."""
        await self.clear_faults()
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.SEV0_RESET, D.FLT_DESC, D.SEV_LOG))
        cases = [
            ("unknown opcode", lambda job: D.opcode_only(UNKNOWN_OPCODE, job, wait=SEM_NEVER)),
            ("reserved header bit on a DMA", lambda job: with_header_bit(
                D.dma(job, 2, "wr", self.builder.DATA_BASE, 0, 8, wait=SEM_NEVER),
                HDR_RESERVED_BIT)),
            ("IRQ_EN on a NOP", lambda job: D.nop(job, irq=True, wait=SEM_NEVER)),
        ]
        records = []
        for i, (name, make) in enumerate(cases):
            job = 0x20 + i
            rd, wr, src, dst, _ = self.copy_parts(job, nbytes)
            descs, rec = self.builder.job(job, [rd, make(job), wr])
            await self.run_ring0(descs, f"job {job:#x}: {name} with WAIT_EN")
            records.append((name, job, rec, src, dst))
        # The error waits on the read's one count, which the write needs.
        job = 0x28
        rd, _, src, dst, spad = self.copy_parts(job, nbytes)
        wr = D.dma(job, 1, "wr", dst, spad, nbytes, wait=SEM_READ)
        bad = D.opcode_only(UNKNOWN_OPCODE, job, wait=SEM_READ)
        descs, rec = self.builder.job(job, [rd, bad, wr])
        await self.run_ring0(descs, f"job {job:#x}: unknown opcode waiting on the read's count")
        records.append(("unknown opcode on the read's count", job, rec, src, dst))
        # The error signals the semaphore that the write waits on.
        job = 0x29
        rd, _, src, dst, spad = self.copy_parts(job, nbytes)
        bad = D.nop(job, irq=True, wait=SEM_NEVER, signal=SEM_ERROR_SIGNAL)
        wr = D.dma(job, 1, "wr", dst, spad, nbytes, wait=SEM_ERROR_SIGNAL)
        descs, rec = self.builder.job(job, [rd, D.fence(job), bad, wr])
        await self.run_ring0(descs, f"job {job:#x}: IRQ_EN on a NOP with WAIT_EN and SIG_EN")
        records.append(("NOP error signalling the write", job, rec, src, dst))
        for name, job, rec, src, dst in records:
            exp = next(r.status for r in self.model.records if r.addr == rec)
            self.sb.expect(exp == D.ST_DESC_ERR, f"'{name}': model status {exp}")
            if not self.check_record(rec, job, exp):
                self.logger.error(f"case '{name}'")
            self.expect_copy(src, dst, nbytes, name)
        await self.desc_count("after the static errors inside jobs")
        await self.check_fault_record("fault record of the static errors inside jobs")
        await self.check_ring_regs()

    async def part_abort(self, nbytes):
        """Part three: default severity, the error aborts its job."""
        ring0 = self.builder.rings[0]
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.clear_faults()
        job = 0x30
        rd, wr, _, _, _ = self.copy_parts(job, nbytes)
        descs, rec = self.builder.job(job, [rd, D.nop(job, irq=True, wait=SEM_NEVER), wr])
        nop_addr = ring0.slot_addr(ring0.prod + 2)
        cons, state = await self.run_ring0(descs, f"job {job:#x}: IRQ_EN on a NOP, default "
                                                  "severity")
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the abort")
        await self.wait_status_idle(limit=RETIRE_LIMIT)
        self.sb.expect(self.record_write(rec) is None, f"the aborted job {job:#x} wrote its "
                       "record")
        got = await self.check_fault_record("fault record of the aborting NOP")
        self.sb.expect(got["src"] == D.FLT_DESC and got["info"] == nop_addr,
                       f"capture {got}: not DESC at the NOP's address {nop_addr:#x}")
        await self.check_ring_regs()
        await self.restart_ring(0)
        await self.clear_faults()
        descs, rec, dst = self.copy_job(0x31, nbytes)
        await self.run_ring0(descs, "the copy job after the restart")
        self.check_record(rec, 0x31, D.ST_OK)
        await self.check_ring_regs()
