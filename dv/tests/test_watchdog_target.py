"""Watchdog target: expiry to irq_fault within 16 core cycles.

A DMA read burst whose memory does not answer (the AXI response timer is
off) leaves DMA channel 0 busy with no progress. The test runs its own copy
of the watchdog counter of the register map (WDOG_LIMIT: per engine,
consecutive cycles busy without a progress pulse, cleared by progress or
idle) on the busy and progress levels that reach the fault manager, and
measures from the cycle in which a counter reaches WDOG_LIMIT to the rise of
irq_fault; the figure is printed and must be at most 16 cycles.

WATCHDOG runs at log severity here, so nothing aborts: after the
measurement the memory answers the burst after all and the job completes.
The watchdog events the counters predict (one per expiry, info = engine,
job = the running job, lowest engine first within a cycle) go into the
model's fault record, which must match FLT_STATUS, FLT_COUNT11 and the
first-error capture. The stalled channel's own watchdog must be among the
expiries; the record, the memory image and the ring state must match the
model.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from env.nh_wdog_monitor import NhWdogMonitor
from model import nh_desc as D

# The targets are measured in the main configuration.
CONFIG = "macrocell"
SEED_WDOG_TARGET = 0x3D06
TARGET_CYCLES = 16


@pyuvm.test()
class TestWatchdogTarget(NhBaseTest):
    """Stalled DMA read: watchdog expiry to irq_fault, fault record."""

    SEED = SEED_WDOG_TARGET
    CYCLE_LIMIT = 150_000

    def mem_config(self):
        return NhMemConfig(rd_lat=(5, 20), wr_lat=(5, 20))

    async def body(self):
        beat = self.cfg.beat_bytes
        limit = int(self.rng.integers(300, 700))
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_WATCHDOG))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        await self.reg_wr(D.REG_WDOG_LIMIT, limit)
        self.sb.expect(await self.regs.rd(D.REG_AXI_TIMEOUT) == 0, "AXI_TIMEOUT not 0")
        job = 0x5D
        nbytes = 8 * beat
        src = self.builder.put(self.fill_random(nbytes))
        dst = self.builder.alloc(nbytes)
        # The third of four read bursts gets no answer (memory agent only:
        # for the model the memory is merely slow).
        hole = src + 4 * beat
        self.mem_cfg.add_error(hole, hole + 1, "drop", "read")
        descs, rec = self.builder.job(job, [
            D.dma(job, 0, "rd", src, 0x200, nbytes, max_len=1),
            D.dma(job, 1, "wr", dst, 0x200, nbytes, fence=True),
        ])  # yapf: disable
        ref = NhWdogMonitor(self.dut, self.env.clocks, limit)
        ref.start()
        await self.submit(0, descs)
        await self.env.irq.wait_level("irq_fault", 1)
        rise = self.env.irq.rises("irq_fault")[0]
        await self.cycles(2 * limit)
        dropped = [b for b in self.mem.rd_log if b["kind"] == "drop"]
        self.sb.expect(len(dropped) == 1, f"{len(dropped)} dropped read bursts, expected one")
        self.mem_cfg.errors.clear()
        for burst in dropped:
            self.mem.release(burst, latency=10)
        cons, state = await self.wait_ring(0)
        await self.wait_quiet()
        await ref.stop()

        # The target: first expiry to irq_fault.
        self.sb.expect(bool(ref.expiries), "no watchdog counter reached WDOG_LIMIT")
        if ref.expiries:
            first_cycle, first_eng = ref.expiries[0]
            latency = rise - first_cycle
            print(f"WATCHDOG TARGET: irq_fault {latency} cycles after engine {first_eng}'s "
                  f"counter reached WDOG_LIMIT={limit} (target {TARGET_CYCLES})")
            self.sb.expect(0 < latency <= TARGET_CYCLES,
                           f"irq_fault {latency} cycles after the expiry, target "
                           f"{TARGET_CYCLES}")
        engines = sorted({e for _, e in ref.expiries})
        self.logger.info(f"expiries (cycle, engine): {ref.expiries}")
        self.sb.expect(D.ENG_DMA0 in engines,
                       f"the stalled channel's watchdog (DMA0) did not expire: {engines}")
        self.sb.expect(set(engines) <= {D.ENG_DMA0, D.ENG_CTRL},
                       f"watchdogs of engines {engines} expired; only DMA0 and the command "
                       "processor were busy without progress")

        # Fault record: the predicted events in expiry order, lowest engine
        # first within a cycle.
        for _, eng in sorted(ref.expiries):
            self.model.faults.event(D.FLT_WATCHDOG, job, eng)
        self.model.run()
        got = await self.check_fault_record("fault record after the watchdog expiries")
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_WATCHDOG)
        self.sb.expect(count == len(ref.expiries),
                       f"FLT_COUNT11 = {count}, {len(ref.expiries)} expiries")
        self.logger.info(f"fault record {got}")
        self.sb.expect(state != D.RING_ST_HALTED, "a log-severity watchdog halted ring 0")
        self.check_record(rec, job, D.ST_OK)
        await self.check_ring_regs()
        self.check_memory("memory after the released burst")
