"""A read response that never comes: response timeout, then a fatal fault.

AXI_TIMEOUT is programmed and the memory agent drops every response to one
DMA read burst. The burst's timer expires: DMA_TIMEOUT is the first error
(source, job and burst address against the model) and the job aborts. The
drain cannot finish while the burst is outstanding, so after QUIESCE_LIMIT
the QUIESCE fault is fatal: fault_fatal rises and stays high until reset.
After a reset the block runs a clean job again.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_AXI_TIMEOUT = 0x7103
AXI_TIMEOUT = 2000
QUIESCE_LIMIT = 4000


@pyuvm.test()
class TestAxiTimeout(NhBaseTest):
    """Dropped read response: DMA_TIMEOUT, then QUIESCE fatal until reset."""

    SEED = SEED_AXI_TIMEOUT
    CYCLE_LIMIT = 150_000

    def mem_config(self):
        return NhMemConfig(rd_lat=(5, 20), wr_lat=(5, 20))

    async def body(self):
        beat = self.cfg.beat_bytes
        await self.regs.wr(D.REG_AXI_TIMEOUT, AXI_TIMEOUT)
        await self.regs.wr(D.REG_QUIESCE_LIMIT, QUIESCE_LIMIT)
        job = 0x71
        nbytes = 12 * beat
        src = self.builder.put(self.fill_random(nbytes))
        self.inject_axi_error(src + 4 * beat, src + 4 * beat + 1, "drop", "read")
        dst = self.builder.alloc(nbytes)
        descs, _ = self.builder.job(job, [
            D.dma(job, 0, "rd", src, 0x100, nbytes, max_len=3),
            D.dma(job, 1, "wr", dst, 0x100, nbytes, fence=True),
        ])  # yapf: disable
        await self.submit(0, descs)
        await self.env.irq.wait_level("fault_fatal", 1)
        fatal_cycle = self.env.irq.rises("fault_fatal")[0]
        fault_cycle = self.env.irq.rises("irq_fault")[0]
        self.model.run()
        dropped = [b for b in self.mem.rd_log if b["kind"] == "drop"]
        self.sb.expect(len(dropped) == 1, f"{len(dropped)} dropped bursts, expected one")
        if dropped:
            wait = fault_cycle - dropped[0]["ar_cycle"]
            self.logger.info(f"irq_fault {wait} cycles after the dropped AR, fault_fatal at "
                             f"{fatal_cycle - fault_cycle} cycles after irq_fault")
            self.sb.expect(AXI_TIMEOUT <= wait <= AXI_TIMEOUT + 64,
                           f"timeout fault {wait} cycles after the AR, limit {AXI_TIMEOUT}")
        got = await self.fault_record()
        exp = self.model_fault_record()
        self.sb.compare_fields(got, {k: v for k, v in exp.items() if k != "status"},
                               "first error after the timeout")
        self.sb.expect(got["status"] >> D.FLT_DMA_TIMEOUT & 1, "FLT_STATUS lacks DMA_TIMEOUT")
        self.sb.expect(got["status"] >> D.FLT_QUIESCE & 1, "FLT_STATUS lacks QUIESCE")
        status = await self.regs.rd(D.REG_STATUS)
        self.sb.expect(status >> 2 & 1, f"STATUS.fatal clear ({status:#x})")
        await self.cycles(3 * QUIESCE_LIMIT)
        self.sb.expect(int(self.dut.fault_fatal.value) == 1, "fault_fatal fell before reset")

        # Reset clears the fatal state; start the model from the same image.
        self.mem_cfg.errors.clear()
        await self.env.clocks.reset()
        self.sb.expect(int(self.dut.fault_fatal.value) == 0, "fault_fatal high after reset")
        self.resync_model()
        await self.wait_init()
        await self.reg_wr(D.REG_IRQ_MASK, 0x3)
        await self.program_rings()
        await self.reg_wr(D.REG_CTRL, 0x1)
        descs, rec, _ = self.copy_job(0x72, 6 * beat)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec, 0x72, D.ST_OK)
        self.check_memory("memory after the reset")
