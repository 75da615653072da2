"""Reset in the middle of traffic.

While a job keeps reads and writes in flight on all channels, both resets
are asserted for a few cycles. The protocol checkers stay quiet across the
reset, the memory agent drops what was in flight, and after the reset every
register shows its reset value (rings idle at index 0, no interrupt, no
fault, not busy) and the outputs are low. The block then runs a clean job
whose memory image matches a model started from the memory as the reset
left it.
"""

import pyuvm

from env.nh_base_test import NhBaseTest, ring_reg
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_RESET = 0x4E5E


@pyuvm.test()
class TestResetTraffic(NhBaseTest):
    """Both resets asserted with AXI traffic outstanding."""

    SEED = SEED_RESET
    CYCLE_LIMIT = 150_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(20, 80), wr_lat=(10, 40), r_stall=0.1, w_stall=0.1)

    async def body(self):
        for n in range(2):
            job = 0x81 + 2 * n
            body = self.long_body(job, blocks=6, block_bytes=32 * self.cfg.beat_bytes)
            descs, _ = self.builder.job(job, body)
            await self.submit(0, descs)
            wait = int(self.rng.integers(300, 1500))
            await self.cycles(wait)
            self.logger.info(f"reset {n} at cycle {self.cycle}, {self.mem.outstanding()} "
                             f"bursts open, {len(self.mem.wr_log)} write bursts so far")
            await self.env.clocks.reset(core_cycles=int(self.rng.integers(3, 20)))
            self.resync_model()
            await self.wait_init()
            # Reset values.
            for r in (0, 1):
                cons, state = await self.ring_state(r)
                self.sb.expect(cons == 0 and state == D.RING_ST_IDLE,
                               f"ring {r} after reset: cons {cons} state {state}")
                prod = await self.regs.rd(ring_reg(r, D.RING_PROD))
                self.sb.expect(prod == 0, f"ring {r} RING_PROD {prod} after reset")
            for off in (D.REG_IRQ_STATUS, D.REG_FLT_STATUS, D.REG_IRQ_MASK):
                got = await self.regs.rd(off)
                exp = self.model.reg_read(off)
                self.sb.expect(got == exp, f"0x{off:03x} after reset: {got:#x}, model {exp:#x}")
            first = await self.regs.rd(D.REG_FLT_FIRST_SRC)
            self.sb.expect(first >> 31 == 0, f"first-error capture valid after reset ({first:#x})")
            status = await self.regs.rd(D.REG_STATUS)
            self.sb.expect(status & 0x1E == 0 and status >> 16 & 1 == 0,
                           f"STATUS {status:#x} after reset")
            for name in ("irq_done", "irq_fault", "fault_fatal"):
                self.sb.expect(int(getattr(self.dut, name).value) == 0, f"{name} high after reset")
            # A clean job after the reset.
            await self.reg_wr(D.REG_IRQ_MASK, 0x3)
            await self.program_rings()
            await self.reg_wr(D.REG_CTRL, 0x1)
            descs, rec, _ = self.copy_job(job + 1, 8 * self.cfg.beat_bytes)
            await self.submit(0, descs)
            await self.env.irq.wait_level("irq_done", 1)
            await self.wait_ring(0)
            await self.wait_quiet()
            self.model.run()
            self.check_record(rec, job + 1, D.ST_OK)
            self.check_memory(f"memory after reset {n}")
            await self.check_ring_regs()
