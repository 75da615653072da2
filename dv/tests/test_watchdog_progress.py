"""Watchdogs stay quiet while work makes progress, and expire when it stops.

Part one: a job of DMA traffic (reads and writes on all four channels,
memory latency at most 40 cycles) runs many times longer than WDOG_LIMIT.
Every engine moves data at least every few dozen cycles, and the command
processor's watchdog takes every engine's progress as its own (fault
manager, "Watchdogs"), so no watchdog may expire: no WATCHDOG event,
FLT_COUNT11 zero, irq_fault low. The reference counters of the test, run on the same activity levels, must
agree that no engine stalled for WDOG_LIMIT cycles.

Part two: a semaphore wait that no command signals keeps the command
processor busy while nothing moves anywhere: the CTRL watchdog (engine 8)
must expire, with the job's id, and only it (WATCHDOG at log severity
leaves the job waiting); a reset ends it.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from env.nh_wdog_monitor import NhWdogMonitor
from model import nh_desc as D

SEED_WDOG_PROGRESS = 0x3D07
WDOG_LIMIT = 400


@pyuvm.test()
class TestWatchdogProgress(NhBaseTest):
    """No watchdog expiry under steady traffic; CTRL expiry on a dead wait."""

    SEED = SEED_WDOG_PROGRESS
    CYCLE_LIMIT = 250_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(5, 40), wr_lat=(5, 40), r_stall=0.1, b_stall=0.1)

    def traffic(self, job, blocks, block_bytes):
        """Each block read on channel 0 or 1 and written back from the
        scratchpad on channel 2 or 3 behind a fence; the next block's read
        overlaps the write (separate scratchpad regions)."""
        body = []
        for i in range(blocks):
            src = self.builder.put(self.fill_random(block_bytes), offset=i % 8)
            dst = self.builder.alloc(block_bytes + 8, offset=(3 * i) % 8)
            spad = i * block_bytes
            body.append(D.dma(job, i % 2, "rd", src, spad, block_bytes, max_len=3))
            body.append(D.dma(job, 2 + i % 2, "wr", dst, spad, block_bytes, max_len=3,
                              fence=True))
        return body

    async def body(self):
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_WATCHDOG))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        await self.reg_wr(D.REG_WDOG_LIMIT, WDOG_LIMIT)
        ref = NhWdogMonitor(self.dut, self.env.clocks, WDOG_LIMIT)
        ref.start()
        job = 0x6A
        body = self.traffic(job, blocks=12, block_bytes=48 * self.cfg.beat_bytes)
        descs, rec = self.builder.job(job, body)
        start = self.cycle
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        await ref.stop()
        length = self.cycle - start
        self.logger.info(f"job of {length} cycles with WDOG_LIMIT {WDOG_LIMIT}; busy cycles "
                         f"per engine {ref.busy_cycles}, progress pulses {ref.progress_pulses}")
        self.sb.expect(length > 4 * WDOG_LIMIT,
                       f"the job took {length} cycles, not much longer than the limit")
        self.sb.expect(not ref.expiries,
                       f"the reference counters saw stalls of WDOG_LIMIT cycles during steady "
                       f"traffic: {ref.expiries}")
        self.sb.expect(ref.busy_cycles[D.ENG_CTRL] > 4 * WDOG_LIMIT,
                       f"the command processor was busy for {ref.busy_cycles[D.ENG_CTRL]} "
                       "cycles only")
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_WATCHDOG)
        first = await self.regs.rd(D.REG_FLT_FIRST_LO)
        self.sb.expect(count == 0, f"{count} WATCHDOG events during steady traffic (first-error "
                       f"info {first}: engine index); reference expiries {ref.expiries}")
        self.sb.expect(not self.env.irq.rises("irq_fault"), "irq_fault rose during steady traffic")
        self.check_record(rec, job, D.ST_OK)
        self.check_memory("memory after the traffic")
        await self.check_fault_record("fault record after the traffic")

        # Part two: a wait on a semaphore that nothing signals.
        await self.clear_faults()
        count0 = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_WATCHDOG)
        self.env.irq.clear()
        ref = NhWdogMonitor(self.dut, self.env.clocks, WDOG_LIMIT)
        ref.start()
        job = 0x6B
        src = self.builder.put(self.fill_random(2 * self.cfg.beat_bytes))
        descs, _ = self.builder.job(job, [D.dma(job, 0, "rd", src, 0x400,
                                                2 * self.cfg.beat_bytes, wait=5)])
        await self.submit(0, descs)
        await self.env.irq.wait_level("irq_fault", 1)
        rise = self.env.irq.rises("irq_fault")[0]
        await self.cycles(WDOG_LIMIT)
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_WATCHDOG) - count0
        got = await self.fault_record()
        await ref.stop()
        self.logger.info(f"dead wait: reference expiries {ref.expiries}, irq_fault at {rise}")
        self.sb.expect([e for _, e in ref.expiries] == [D.ENG_CTRL],
                       f"reference expiries {ref.expiries}, expected the command processor only")
        self.sb.expect(count == 1, f"{count} WATCHDOG events on the dead wait, expected one")
        self.sb.compare_fields(got, {"valid": 1, "src": D.FLT_WATCHDOG, "job": job,
                                     "info": D.ENG_CTRL}, "capture of the dead-wait expiry")
        if ref.expiries:
            latency = rise - ref.expiries[0][0]
            self.sb.expect(0 < latency <= 16, f"irq_fault {latency} cycles after the expiry")
        # A reset ends the hung job (the abort sequence is the abort tests'
        # subject); the fault state is gone with it.
        await self.env.clocks.reset()
        self.resync_model()
        await self.wait_init()
        self.sb.expect(await self.regs.rd(D.REG_FLT_STATUS) == 0, "FLT_STATUS after reset")
