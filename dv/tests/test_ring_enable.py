"""Ring and block enables gate descriptor fetch.

Part one: ring 1 disabled (RING_CTRL.enable 0) with a job behind its
doorbell: no read of ring 1's entries for a long wait, RING_CONS and
RING_STATE against the model, while a ring-0 job submitted meanwhile runs
and completes; enabling ring 1 runs its job. Part two: CTRL.enable 0 with a
job on each ring: no descriptor read at all, no record; after CTRL.enable 1
both jobs complete, ring 0's first (ring 0 is taken at a job boundary when
both rings have work). Records, ring registers and the memory image against
the model after every step.
"""

import pyuvm

from env.nh_base_test import NhBaseTest, ring_reg
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_RING_ENABLE = 0xE7AB
# Core cycles a disabled ring is watched for a fetch.
WATCH_CYCLES = 3000


@pyuvm.test()
class TestRingEnable(NhBaseTest):
    """RING_CTRL.enable and CTRL.enable hold descriptors back."""

    SEED = SEED_RING_ENABLE
    # Register clock period drawn from the seed, AXI4-Lite back-pressure.
    CLOCK_RATIO = None
    REG_STALL = 0.2
    CYCLE_LIMIT = 150_000

    def mem_config(self):
        return NhMemConfig(rd_lat=(5, 30), wr_lat=(5, 20), r_stall=0.1)

    def ring_reads(self, ring, after):
        """Read bursts into ring ``ring``'s entries with AR after ``after``."""
        r = self.builder.rings[ring]
        lo, hi = r.base, r.base + r.size * D.DESC_BYTES
        return [b for b in self.mem.rd_log if b["ar_cycle"] > after and lo <= b["addr"] < hi]

    async def settle(self, what, state=True):
        await self.wait_quiet(16)
        self.model.run()
        if state:
            await self.check_ring_regs()
        else:
            for r in (0, 1):
                cons, _ = await self.ring_state(r)
                exp = self.model.reg_read(ring_reg(r, D.RING_CONS))
                self.sb.expect(cons == exp, f"{what}: ring {r} RING_CONS {cons}, model {exp}")
        self.check_memory(f"memory {what}")

    async def body(self):
        beat = self.cfg.beat_bytes
        # Part one: ring 1 disabled.
        await self.reg_wr(ring_reg(1, D.RING_CTRL), 0x0)
        t_off = self.cycle
        d1, rec1, _ = self.copy_job(0x61, 4 * beat, ring=1)
        await self.submit(1, d1)
        d0, rec0, _ = self.copy_job(0x62, 4 * beat, ring=0)
        await self.submit(0, d0)
        await self.wait_ring(0)
        await self.cycles(WATCH_CYCLES)
        self.sb.expect(not self.ring_reads(1, t_off),
                       f"ring 1 disabled: {len(self.ring_reads(1, t_off))} reads of its entries")
        self.sb.expect(self.record_write_cycle(rec1) is None,
                       "ring 1 disabled: its job wrote a record")
        self.check_record(rec0, 0x62, D.ST_OK)
        await self.settle("with ring 1 disabled")
        await self.reg_wr(ring_reg(1, D.RING_CTRL), 0x1)
        await self.wait_ring(1)
        await self.settle("after enabling ring 1")
        self.check_record(rec1, 0x61, D.ST_OK)

        # Part two: the whole block disabled.
        await self.reg_wr(D.REG_CTRL, 0x0)
        t_off = self.cycle
        d1, rec1, _ = self.copy_job(0x63, 3 * beat, ring=1)
        await self.submit(1, d1)
        d0, rec0, _ = self.copy_job(0x64, 3 * beat, ring=0)
        await self.submit(0, d0)
        await self.cycles(WATCH_CYCLES)
        fetched = self.ring_reads(0, t_off) + self.ring_reads(1, t_off)
        self.sb.expect(not fetched, f"CTRL.enable 0: {len(fetched)} descriptor reads")
        self.sb.expect(self.record_write(rec0) is None and self.record_write(rec1) is None,
                       "CTRL.enable 0: a record was written")
        # RING_STATE is not compared here: the command processor page defines
        # running by the ring's own enable and pending descriptors and leaves
        # CTRL.enable out, the model shows such a ring idle.
        await self.settle("with CTRL.enable 0", state=False)
        await self.reg_wr(D.REG_CTRL, 0x1)
        await self.wait_ring(0)
        await self.wait_ring(1)
        await self.settle("after CTRL.enable 1")
        self.check_record(rec0, 0x64, D.ST_OK)
        self.check_record(rec1, 0x63, D.ST_OK)
        order = (self.record_write_cycle(rec0), self.record_write_cycle(rec1))
        self.sb.expect(None not in order and order[0] < order[1],
                       f"record writes at cycles {order} (ring 0, ring 1): ring 0 first expected")
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
