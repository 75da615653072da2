"""Response time-out at log severity: the job runs on.

DMA_TIMEOUT is set to log and AXI_TIMEOUT programmed; the memory agent drops
every response to one DMA read burst. By the fault table and the DMA
descriptor rules, the burst's timer expires, the read descriptor completes
with status AXI_TIMEOUT (its data not written to the scratchpad) and raises
one DMA_TIMEOUT event with the burst's address; at log severity nothing
aborts, so the job's later descriptors run and JOB_END writes the record
with the job's first error status (model). The ring stays running, no
QUIESCE fault occurs, fault_fatal stays low, and a second job on the same
channel completes correctly although the dropped burst never returns.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_AXI_TIMEOUT_LOG = 0x7105
AXI_TIMEOUT = 1500
QUIESCE_LIMIT = 3000


@pyuvm.test()
class TestAxiTimeoutLog(NhBaseTest):
    """Dropped read response with DMA_TIMEOUT at log: record, no abort."""

    SEED = SEED_AXI_TIMEOUT_LOG
    CYCLE_LIMIT = 150_000

    def mem_config(self):
        return NhMemConfig(rd_lat=(5, 20), wr_lat=(5, 20))

    async def body(self):
        beat = self.cfg.beat_bytes
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DMA_TIMEOUT))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        await self.regs.wr(D.REG_AXI_TIMEOUT, AXI_TIMEOUT)
        await self.regs.wr(D.REG_QUIESCE_LIMIT, QUIESCE_LIMIT)
        job = 0x75
        nbytes = 12 * beat
        src = self.builder.put(self.fill_random(nbytes))
        self.inject_axi_error(src + 4 * beat, src + 4 * beat + 1, "drop", "read")
        dst = self.builder.alloc(nbytes)
        src2 = self.builder.put(self.fill_random(4 * beat))
        dst2 = self.builder.alloc(4 * beat)
        descs, rec = self.builder.job(job, [
            D.dma(job, 0, "rd", src, 0x100, nbytes, max_len=3),
            D.dma(job, 1, "wr", dst, 0x100, nbytes, fence=True),
            D.dma(job, 0, "rd", src2, 0x800, 4 * beat, fence=True),
            D.dma(job, 2, "wr", dst2, 0x800, 4 * beat, fence=True),
        ])  # yapf: disable
        await self.submit(0, descs)
        _, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state != D.RING_ST_HALTED, "ring 0 halted at log severity")
        exp = next((r for r in self.model.records if r.addr == rec), None)
        self.sb.expect(exp is not None and exp.status == D.ST_AXI_TIMEOUT,
                       f"model record {exp}: expected status AXI_TIMEOUT")
        if exp is not None:
            self.check_record(rec, job, exp.status)
        got = await self.check_fault_record("fault record after the time-out")
        self.sb.expect(got["src"] == D.FLT_DMA_TIMEOUT, f"capture {got}")
        self.sb.expect(got["status"] >> D.FLT_QUIESCE & 1 == 0, "QUIESCE at log severity")
        self.sb.expect(int(self.dut.fault_fatal.value) == 0, "fault_fatal high")
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DMA_TIMEOUT)
        self.sb.expect(count == 1, f"FLT_COUNT7 {count}, expected 1")
        self.check_memory("memory after the job")
        await self.check_ring_regs()
        await self.clear_faults()
        # A second job on the same channels, the dropped burst still open.
        self.mem_cfg.errors.clear()
        self.model.clear_axi_errors()
        descs, rec2, _ = self.copy_job(job + 1, 6 * beat, chan_in=0, chan_out=1)
        await self.submit(0, descs)
        _, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state != D.RING_ST_HALTED, "ring 0 halted on the second job")
        self.check_record(rec2, job + 1, D.ST_OK)
        self.check_memory("memory after the second job")
        await self.regs.wr(D.REG_AXI_TIMEOUT, 0)
