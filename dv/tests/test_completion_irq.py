"""Completion records and the done interrupt.

Jobs on both rings, with and without IRQ_EN on JOB_END. For every job: the
record's job id and status against the model, its cycle count (bytes 8..15)
above zero and no larger than the core cycles from the doorbell to the
record's last W beat, IRQ_STATUS against the model, irq_done rising exactly
once for a job with IRQ_EN (after the B response of its record: completion
means visible) and never for a job without it, the memory image against the
model. Then two IRQ_EN jobs back to back without a clear (the line rises once
and stays high), and a job with the done interrupt masked: IRQ_RAW and
IRQ_STATUS show it, irq_done stays low, unmasking raises the line, the W1C
clear drops it.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CPL_IRQ = 0xC917
# Core cycles a register write may take to reach the interrupt output after
# its B response (the register file acts on the write before it answers).
IRQ_SETTLE = 16


@pyuvm.test()
class TestCompletionIrq(NhBaseTest):
    """Completion records, IRQ_EN, irq_done, IRQ_MASK and IRQ_RAW."""

    SEED = SEED_CPL_IRQ
    # Register clock period drawn from the seed, AXI4-Lite back-pressure.
    CLOCK_RATIO = None
    REG_STALL = 0.2
    CYCLE_LIMIT = 200_000
    RING_SIZES = (16, 16)

    def mem_config(self):
        # B responses late and stalled, so that an interrupt raised before
        # the record's B response shows.
        return NhMemConfig(rd_lat=(5, 30), wr_lat=(20, 60), w_stall=0.1, b_stall=0.3)

    def check_cycle_count(self, rec, job, t_doorbell):
        count = int.from_bytes(self.mem.read_bytes(rec + 8, 8), "little")
        burst = self.record_write(rec)
        if not self.sb.expect(burst is not None, f"job {job}: no write of its record seen"):
            return None
        window = burst["w"][-1][0] - t_doorbell
        self.logger.info(f"job {job}: record cycle count {count}, doorbell to record {window}")
        self.sb.expect(0 < count <= window, f"job {job}: record cycle count {count}, expected "
                       f"1 to {window} (doorbell to the record's last W beat)")
        return burst

    async def check_irq_status(self, what):
        got = await self.regs.rd(D.REG_IRQ_STATUS)
        exp = self.model.reg_read(D.REG_IRQ_STATUS)
        self.sb.expect(got == exp, f"{what}: IRQ_STATUS {got:#x}, model {exp:#x}")
        return got

    async def one_job(self, ring, job, irq):
        """Run one copy job; return (record address, record burst)."""
        descs, rec, _ = self.copy_job(job, int(self.rng.integers(1, 6 * self.cfg.beat_bytes)),
                                      ring=ring, irq=irq)
        t_doorbell = self.cycle
        await self.submit(ring, descs)
        await self.wait_ring(ring)
        await self.wait_quiet(16)
        self.model.run()
        self.check_record(rec, job, D.ST_OK)
        burst = self.check_cycle_count(rec, job, t_doorbell)
        self.check_memory(f"memory after job {job}")
        return rec, burst

    async def body(self):
        irq_mon = self.env.irq
        # Part one: one job at a time, the status cleared before each.
        flags = [True, False, True, False, False, True, True, False]
        for n, irq in enumerate(flags):
            ring = n % 2
            job = 0x10 + n
            await self.clear_irq()
            await self.cycles(IRQ_SETTLE)
            before = len(irq_mon.rises("irq_done"))
            _, burst = await self.one_job(ring, job, irq)
            rises = irq_mon.rises("irq_done")[before:]
            self.sb.expect(len(rises) == int(irq), f"job {job} (ring {ring}, IRQ_EN {irq}): "
                           f"irq_done rose {len(rises)} times")
            if rises and burst is not None and burst["b_cycle"] is not None:
                self.sb.expect(rises[0] > burst["b_cycle"],
                               f"job {job}: irq_done at cycle {rises[0]}, before the record's "
                               f"B response (not before cycle {burst['b_cycle']})")
            status = await self.check_irq_status(f"job {job}")
            self.sb.expect(status & 0x1 == int(irq), f"job {job}: IRQ_STATUS.done {status & 1}")
            self.sb.expect(irq_mon.level["irq_done"] == int(irq),
                           f"job {job}: irq_done level {irq_mon.level['irq_done']}")

        # Part two: two IRQ_EN jobs back to back, no clear in between.
        await self.clear_irq()
        await self.cycles(IRQ_SETTLE)
        self.sb.expect(irq_mon.level["irq_done"] == 0, "irq_done high after the W1C clear")
        before = len(irq_mon.rises("irq_done"))
        d1, rec1, _ = self.copy_job(0x20, 3 * self.cfg.beat_bytes, irq=True)
        d2, rec2, _ = self.copy_job(0x21, 2 * self.cfg.beat_bytes, irq=True)
        await self.submit(0, d1 + d2)
        await self.wait_ring(0)
        await self.wait_quiet(16)
        self.model.run()
        self.check_record(rec1, 0x20, D.ST_OK)
        self.check_record(rec2, 0x21, D.ST_OK)
        rises = irq_mon.rises("irq_done")[before:]
        self.sb.expect(len(rises) == 1, f"two IRQ_EN jobs without a clear: irq_done rose "
                       f"{len(rises)} times, expected once (a sticky level)")
        self.sb.expect(irq_mon.level["irq_done"] == 1, "irq_done fell without a clear")
        await self.check_irq_status("after two IRQ_EN jobs")

        # Part three: done masked.
        await self.clear_irq()
        await self.reg_wr(D.REG_IRQ_MASK, 0x2)
        await self.cycles(IRQ_SETTLE)
        before = len(irq_mon.rises("irq_done"))
        await self.one_job(1, 0x22, True)
        self.sb.expect(len(irq_mon.rises("irq_done")) == before,
                       "irq_done rose with IRQ_MASK.done clear")
        raw = await self.regs.rd(D.REG_IRQ_RAW)
        self.sb.expect(raw & 0x1 == 1, f"IRQ_RAW {raw:#x}: done not set with the mask off")
        await self.check_irq_status("job with done masked")
        await self.reg_wr(D.REG_IRQ_MASK, 0x3)
        await self.cycles(IRQ_SETTLE)
        self.sb.expect(irq_mon.level["irq_done"] == 1,
                       "unmasking a set IRQ_STATUS.done did not raise irq_done")
        await self.clear_irq()
        await self.cycles(IRQ_SETTLE)
        self.sb.expect(irq_mon.level["irq_done"] == 0, "irq_done high after the W1C clear")
        raw = await self.regs.rd(D.REG_IRQ_RAW)
        self.sb.expect(raw & 0x1 == 0, f"IRQ_RAW {raw:#x} after the W1C clear")
        self.sb.expect(len(irq_mon.rises("irq_fault")) == 0, "irq_fault rose")
        self.check_memory("memory at the end")
        await self.check_ring_regs()
