"""A write response that never comes while another channel's B responses
arrive.

AXI_TIMEOUT is programmed and the memory agent drops the B response of the
first write burst of a DMA store on channel 3. While that burst's response
timer runs, channel 2 streams many short write bursts, so B responses of
another channel's bursts keep arriving up to and past the moment the timer
expires (the test checks from the agent's log that the last B response
before the fault belongs to channel 2). The time-out must be charged to the
burst whose timer expired: DMA_TIMEOUT is the first error, with the job id
and the dropped burst's AWADDR (against the model), and irq_fault rises no
earlier than AXI_TIMEOUT and no later than AXI_TIMEOUT + 64 cycles after
the dropped burst's AW. The job aborts (default severity): no completion
record, no write beat with a strobe after the fault into the job's
destinations. The dropped response keeps the DMA from quiescing, so after
QUIESCE_LIMIT the QUIESCE fault is fatal and fault_fatal stays high until
reset; after a reset a clean job completes.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_AXI_WR_TIMEOUT = 0x7104
AXI_TIMEOUT = 1200
QUIESCE_LIMIT = 3000


@pyuvm.test()
class TestAxiWrTimeout(NhBaseTest):
    """Dropped B response on channel 3 while channel 2's B responses arrive."""

    SEED = SEED_AXI_WR_TIMEOUT
    CYCLE_LIMIT = 200_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(5, 20), wr_lat=(20, 40), reorder=True)

    async def body(self):
        beat = self.cfg.beat_bytes
        await self.regs.wr(D.REG_AXI_TIMEOUT, AXI_TIMEOUT)
        await self.regs.wr(D.REG_QUIESCE_LIMIT, QUIESCE_LIMIT)
        job = 0x73
        # Channel 2: 96 bursts of 4 beats, one ID at a time in the smallcell
        # (the other write ID is held by the dropped burst), at 20 to 40
        # cycles each: longer than AXI_TIMEOUT.
        stream = 96 * 4 * beat
        stream_dst = self.builder.alloc(stream)
        # Channel 3: the store whose first burst loses its response.
        nbytes = 8 * beat
        dst = self.builder.alloc(nbytes + 64)
        dst = dst + (-dst) % 64
        self.inject_axi_error(dst, dst + 1, "drop", "write")
        descs, rec = self.builder.job(job, [
            D.dma(job, 2, "wr", stream_dst, 0x0, stream, max_len=3),
            D.dma(job, 3, "wr", dst, 0x0, nbytes, max_len=3),
        ])  # yapf: disable
        await self.submit(0, descs)
        await self.env.irq.wait_level("irq_fault", 1)
        fault_cycle = self.env.irq.rises("irq_fault")[0]
        await self.env.irq.wait_level("fault_fatal", 1)
        self.model.run()

        dropped = [b for b in self.mem.wr_log if b["kind"] == "drop"]
        self.sb.expect(len(dropped) == 1, f"{len(dropped)} dropped write bursts, expected one")
        if dropped:
            wait = fault_cycle - dropped[0]["aw_cycle"]
            self.logger.info(f"irq_fault {wait} cycles after the dropped AW")
            self.sb.expect(AXI_TIMEOUT <= wait <= AXI_TIMEOUT + 64,
                           f"time-out fault {wait} cycles after the AW, limit {AXI_TIMEOUT}")
        # The stimulus: B responses of channel 2 arrived just before the fault.
        answered = [b for b in self.mem.wr_log
                    if b["b_cycle"] is not None and b["b_cycle"] < fault_cycle]
        last = max(answered, key=lambda b: b["b_cycle"]) if answered else None
        on_stream = last is not None and stream_dst <= last["addr"] < stream_dst + stream
        after = [b for b in self.mem.wr_log
                 if b["b_cycle"] is not None and b["b_cycle"] >= fault_cycle - 64
                 and stream_dst <= b["addr"] < stream_dst + stream]
        self.logger.info(f"last B response before the fault: "
                         f"{None if last is None else (hex(last['addr']), last['b_cycle'])}; "
                         f"{len(after)} channel-2 B responses from 64 cycles before the fault")
        self.sb.expect(on_stream, "the last B response before the fault was not channel 2's: "
                       "the stimulus did not cover the case")
        got = await self.fault_record()
        exp = self.model_fault_record()
        self.sb.compare_fields(got, {k: v for k, v in exp.items() if k != "status"},
                               "first error after the write time-out")
        self.sb.expect(got["src"] == D.FLT_DMA_TIMEOUT and got["job"] == job
                       and got["info"] == dst,
                       f"capture {got}: expected DMA_TIMEOUT, job {job:#x}, info {dst:#x}")
        self.sb.expect(got["status"] >> D.FLT_QUIESCE & 1, "FLT_STATUS lacks QUIESCE")
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DMA_TIMEOUT)
        self.sb.expect(count == 1, f"FLT_COUNT7 {count}, expected 1")
        self.check_no_write_after(fault_cycle, "write time-out",
                                  [(dst, dst + nbytes), (rec, rec + D.REC_BYTES)])
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       "the aborted job wrote its completion record")
        await self.cycles(2 * QUIESCE_LIMIT)
        self.sb.expect(int(self.dut.fault_fatal.value) == 1, "fault_fatal fell before reset")

        self.mem_cfg.errors.clear()
        await self.env.clocks.reset()
        self.sb.expect(int(self.dut.fault_fatal.value) == 0, "fault_fatal high after reset")
        self.resync_model()
        await self.wait_init()
        await self.reg_wr(D.REG_IRQ_MASK, 0x3)
        await self.program_rings()
        await self.reg_wr(D.REG_CTRL, 0x1)
        descs, rec2, _ = self.copy_job(0x74, 6 * beat)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec2, 0x74, D.ST_OK)
        self.check_memory("memory after the reset")
