"""Severity of one source inside a job: log, abort, fatal.

The same fault (SLVERR on a DMA read burst, DMA_RD) is raised inside a job
three times, at the three severities of FLT_SEV0:

* log: the job runs to its completion record (status as the model gives
  it), the ring stays usable;
* abort: the job aborts: no record, ring 0 halted, engines idle, nothing
  written after irq_fault; a restart and a clean job follow;
* fatal: the job aborts and fault_fatal and STATUS.fatal rise and stay high
  (through W1C, FLT_CLEAR and thousands of cycles), and the command
  processor starts no further job until reset; after reset a clean job
  completes.

Each step compares the fault record (status, capture, count) with the
model's.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

SEED_FAULT_SEV = 0x5E77


def with_sev(word, src, sev):
    return (word & ~(0x3 << (2 * src))) | (sev << (2 * src))


@pyuvm.test()
class TestFaultSeverity(NhBaseTest):
    """DMA_RD at log, abort and fatal severity inside a job."""

    SEED = SEED_FAULT_SEV
    CYCLE_LIMIT = 250_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(4, 30), wr_lat=(4, 30), r_stall=0.1)

    def faulty_job(self, job):
        """Read with a failing second burst, then a fenced copy back."""
        beat = self.cfg.beat_bytes
        src = self.builder.put(self.fill_random(8 * beat))
        self.inject_axi_error(src + 2 * beat, src + 2 * beat + 1, "slverr", "read")
        dst = self.builder.alloc(8 * beat)
        body = [D.dma(job, 0, "rd", src, 0x300, 8 * beat, max_len=1),
                D.dma(job, 1, "wr", dst, 0x300, 8 * beat, fence=True)]
        return self.builder.job(job, body)

    async def count(self):
        return await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DMA_RD)

    async def clean_job(self, job):
        descs, rec, _ = self.copy_job(job, 4 * self.cfg.beat_bytes)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec, job, D.ST_OK)

    async def body(self):
        # Log.
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.SEV0_RESET, D.FLT_DMA_RD, 0))
        job = 0xE1
        descs, rec = self.faulty_job(job)
        await self.submit(0, descs)
        cons, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state != D.RING_ST_HALTED, "log severity: ring 0 halted")
        exp = next(r for r in self.model.records if r.addr == rec)
        self.check_record(rec, job, exp.status)
        await self.check_fault_record("log severity")
        got = await self.count()
        self.sb.expect(got == self.model.faults.counts[D.FLT_DMA_RD], f"log: FLT_COUNT5 {got}")
        self.check_memory("log severity: memory")
        await self.clear_faults()

        # Abort (the reset value of the field).
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        self.env.irq.clear()
        job = 0xE2
        descs, rec = self.faulty_job(job)
        await self.submit(0, descs)
        await self.env.irq.wait_level("irq_fault", 1)
        fault_cycle = self.env.irq.rises("irq_fault")[0]
        cons, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state == D.RING_ST_HALTED, f"abort severity: ring 0 state {state}")
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       "abort severity: the aborted job wrote a completion record")
        self.check_no_write_after(fault_cycle, "abort severity")
        await self.check_fault_record("abort severity")
        await self.check_ring_regs()
        self.check_memory("abort severity: memory")
        self.sb.expect(int(self.dut.fault_fatal.value) == 0, "abort severity: fault_fatal high")
        await self.clear_faults()
        await self.restart_ring(0)
        await self.clean_job(0xE3)

        # Fatal.
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(D.SEV0_RESET, D.FLT_DMA_RD, 2))
        job = 0xE4
        descs, rec = self.faulty_job(job)
        await self.submit(0, descs)
        await self.env.irq.wait_level("fault_fatal", 1)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        await self.check_fault_record("fatal severity")
        status = await self.regs.rd(D.REG_STATUS)
        self.sb.expect(status >> 2 & 1, f"fatal severity: STATUS.fatal clear ({status:#x})")
        await self.clear_faults()
        descs, rec2, _ = self.copy_job(0xE5, 4 * self.cfg.beat_bytes)
        await self.submit(0, descs)
        await self.cycles(4000)
        self.sb.expect(int(self.dut.fault_fatal.value) == 1, "fault_fatal fell before reset")
        self.sb.expect(self.mem.read_bytes(rec2, D.REC_BYTES) == bytes(D.REC_BYTES),
                       "a job ran after the fatal fault")
        await self.check_ring_regs()
        await self.env.clocks.reset()
        self.mem_cfg.errors.clear()
        self.resync_model()
        await self.wait_init()
        self.sb.expect(int(self.dut.fault_fatal.value) == 0, "fault_fatal high after reset")
        await self.reg_wr(D.REG_IRQ_MASK, 0x3)
        await self.program_rings()
        await self.reg_wr(D.REG_CTRL, 0x1)
        await self.clean_job(0xE6)
        self.check_memory("memory after the reset")
