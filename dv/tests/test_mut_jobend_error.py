"""A JOB_END with a descriptor error ends its job without a completion record.

With the DESC fault at log severity, three jobs each copy a block with two
DMA commands and end with a bad JOB_END: one naming another job's id, one
with a nonzero reserved body word, one with reserved header bits 31:28 set.
Per the descriptor formats such a JOB_END is a descriptor error: the job
ends, no completion record is written (the record slot keeps the bytes it
held before the job), and a DESC fault is counted. The memory image, the
ring registers and the fault record are compared with the model; a clean
job afterwards must complete with its record on the same ring.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_JOBEND_ERROR = 0x7E0D
# First reserved body word of JOB_END (the words after the record address).
JE_FIRST_RESERVED_WORD = 4
HDR_RESERVED_BIT = 28


def wrong_job(job, rec):
    return D.job_end((job + 1) & 0xFF, rec)


def reserved_word(job, rec):
    words = D.words_of(D.job_end(job, rec))
    words[JE_FIRST_RESERVED_WORD] = 0x1
    return D.raw(words)


def reserved_header(job, rec):
    words = D.words_of(D.job_end(job, rec))
    words[0] |= 1 << HDR_RESERVED_BIT
    return D.raw(words)


@pyuvm.test()
class TestMutJobEndError(NhBaseTest):
    """Bad JOB_END descriptors at log severity, then a clean job."""

    SEED = SEED_JOBEND_ERROR
    CYCLE_LIMIT = 200_000

    async def body(self):
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        cases = (("JOB_END of another job", wrong_job),
                 ("JOB_END with a reserved body word", reserved_word),
                 ("JOB_END with a reserved header bit", reserved_header))
        for i, (name, make) in enumerate(cases):
            job = 0x50 + i
            descs, rec, _ = self.copy_job(job, 2 * self.cfg.beat_bytes)
            descs[-1] = make(job, rec)
            before = bytes(self.mem.read_bytes(rec, D.REC_BYTES))
            self.logger.info(f"job {job:#x}: {name}")
            await self.submit(0, descs)
            await self.wait_ring(0)
            await self.wait_quiet(16)
            after = bytes(self.mem.read_bytes(rec, D.REC_BYTES))
            self.sb.expect(after == before,
                           f"'{name}': a completion record was written at {rec:#x}")
            self.check_memory(f"memory after the job with '{name}'")
        await self.check_ring_regs()
        await self.check_fault_record("fault record after the bad JOB_END descriptors")

        job = 0x5F
        descs, rec, _ = self.copy_job(job, 2 * self.cfg.beat_bytes)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(rec, job, D.ST_OK)
        self.check_memory("memory after the clean job")
        await self.check_ring_regs()
