"""Performance counters against the traffic the test generated.

With the block idle, PERF_CTRL clears the counters. One job then moves
data on all four DMA channels at once (two reads, two writes, AR
back-pressure from the memory) while the test counts on the AXI4 port, in
the middle of every core cycle, the R beats, the W beats and the cycles
with ARVALID high and ARREADY low. With the block idle again:

* PERF_AXI_RD, PERF_AXI_WR and PERF_AR_STALL equal the test's own counts
  (descriptor fetches and the completion record included);
* PERF_BUSY of each DMA channel covers at least the span from the first
  address handshake of its bursts to their last R beat or B response, the
  command processor's covers the span from the first descriptor fetch to
  the completion record's B response, and the engines that had no command
  (ARRAY, VECTOR, SELECT, ATTN) read 0; every busy count also equals the
  number of cycles the engine's busy level was high;
* PERF_CYCLES advances by the core cycles between two reads, within the
  windows of the two register accesses;
* a second PERF_CTRL clear brings every counter back to 0 (PERF_CYCLES to
  the cycles since the clear).
"""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from env.nh_wdog_monitor import NhWdogMonitor
from model import nh_desc as D

SEED_PERF = 0x9E2F
ENGINES_UNUSED = (D.ENG_ARRAY, D.ENG_VECTOR, D.ENG_SELECT, D.ENG_ATTN)


@pyuvm.test()
class TestPerfCounters(NhBaseTest):
    """Busy, beat, stall and cycle counters against the test's counts."""

    SEED = SEED_PERF
    CYCLE_LIMIT = 200_000

    def mem_config(self):
        return NhMemConfig(rd_lat=(4, 30), wr_lat=(4, 30), ar_stall=0.3, r_stall=0.15,
                           w_stall=0.15, b_stall=0.1)

    async def count_beats(self):
        """Handshakes on the AXI4 port, sampled in the middle of each cycle."""
        dut = self.dut
        edge = FallingEdge(dut.clk)
        while self.counting:
            await edge
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                self.beats["rd"] += 1
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                self.beats["wr"] += 1
            if int(dut.m_axi_arvalid.value) and not int(dut.m_axi_arready.value):
                self.beats["ar_stall"] += 1

    async def perf(self):
        regs = {f"busy{n}": D.REG_PERF_BUSY0 + 4 * n for n in range(D.ENG_NUM)}
        regs.update(rd=D.REG_PERF_AXI_RD, wr=D.REG_PERF_AXI_WR, ar_stall=D.REG_PERF_AR_STALL)
        return {k: await self.regs.rd(off) for k, off in regs.items()}

    async def timed_cycles(self):
        """PERF_CYCLES with the core cycles of the access's start and end."""
        start = self.cycle
        value = await self.regs.rd(D.REG_PERF_CYCLES)
        return value, start, self.cycle

    async def body(self):
        beat = self.cfg.beat_bytes
        await self.wait_status_idle()
        await self.wait_quiet()
        self.beats = {"rd": 0, "wr": 0, "ar_stall": 0}
        self.counting = True
        cocotb.start_soon(self.count_beats())
        busy_ref = NhWdogMonitor(self.dut, self.env.clocks, limit=1 << 40)
        busy_ref.start()
        clear_start = self.cycle
        await self.regs.wr(D.REG_PERF_CTRL, 0x1)
        clear_end = self.cycle

        job = 0x77
        sizes = [40 * beat, 24 * beat, 32 * beat, 16 * beat]
        srcs = [self.builder.put(self.fill_random(n)) for n in sizes[:2]]
        dsts = [self.builder.alloc(n) for n in sizes[2:]]
        spads = [0x0000, 0x1000, 0x2000, 0x2800]
        body = [
            D.dma(job, 0, "rd", srcs[0], spads[0], sizes[0], max_len=3),
            D.dma(job, 1, "rd", srcs[1], spads[1], sizes[1], max_len=7),
            D.dma(job, 2, "wr", dsts[0], spads[2], sizes[2], max_len=3),
            D.dma(job, 3, "wr", dsts[1], spads[3], sizes[3], max_len=1),
        ]
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        await self.wait_status_idle()
        await self.cycles(16)
        self.counting = False
        await busy_ref.stop()
        self.check_record(rec, job, D.ST_OK)
        self.check_memory("memory after the traffic")

        got = await self.perf()
        window = self.cycle - clear_start
        self.logger.info(f"counters {got}; test's counts {self.beats}; busy levels "
                         f"{busy_ref.busy_cycles}")
        for key in ("rd", "wr", "ar_stall"):
            self.sb.expect(got[key] == self.beats[key],
                           f"PERF counter {key} = {got[key]}, the test counted {self.beats[key]}")
        self.sb.expect(self.beats["ar_stall"] > 0, "the memory never stalled AR")
        for e in range(D.ENG_NUM):
            self.sb.expect(got[f"busy{e}"] == busy_ref.busy_cycles[e],
                           f"PERF_BUSY{e} = {got[f'busy{e}']}, busy level high for "
                           f"{busy_ref.busy_cycles[e]} cycles")
        for e in ENGINES_UNUSED:
            self.sb.expect(got[f"busy{e}"] == 0, f"PERF_BUSY{e} = {got[f'busy{e}']} for an "
                           "engine without commands")
        # Spans on the bus per channel (each channel's memory range).
        ranges = [(srcs[0], sizes[0]), (srcs[1], sizes[1]), (dsts[0], sizes[2]),
                  (dsts[1], sizes[3])]
        for chan, (lo, n) in enumerate(ranges):
            log = self.mem.rd_log if chan < 2 else self.mem.wr_log
            mine = [b for b in log if lo - beat < b["addr"] < lo + n]
            first = min(b["ar_cycle"] if chan < 2 else b["aw_cycle"] for b in mine)
            last = max(b["last_r"] if chan < 2 else b["b_cycle"] for b in mine)
            span = last - first
            self.logger.info(f"DMA{chan}: {len(mine)} bursts over {span} cycles, busy "
                             f"{got[f'busy{chan}']}")
            self.sb.expect(span <= got[f"busy{chan}"] <= window,
                           f"PERF_BUSY{chan} = {got[f'busy{chan}']}, its bursts spanned {span}, "
                           f"{window} cycles since the clear")
        all_first = min(b["ar_cycle"] for b in self.mem.rd_log if b["ar_cycle"] >= clear_start)
        rec_b = max(b["b_cycle"] for b in self.mem.wr_log if b["addr"] <= rec < b["addr"] + 64)
        span = rec_b - all_first
        self.sb.expect(span <= got[f"busy{D.ENG_CTRL}"] <= window,
                       f"PERF_BUSY8 = {got[f'busy{D.ENG_CTRL}']}, the job spanned {span} cycles "
                       "from the first fetch to the record's B")

        # PERF_CYCLES: two reads, each sampled somewhere inside its window.
        v1, s1, e1 = await self.timed_cycles()
        await self.cycles(int(self.rng.integers(500, 2000)))
        v2, s2, e2 = await self.timed_cycles()
        self.sb.expect(s1 - clear_end <= v1 <= e1 - clear_start,
                       f"PERF_CYCLES {v1}, read within {s1 - clear_end}..{e1 - clear_start} "
                       "cycles of the clear")
        self.sb.expect(s2 - e1 <= v2 - v1 <= e2 - s1,
                       f"PERF_CYCLES advanced by {v2 - v1}, the reads were {s2 - e1}..{e2 - s1} "
                       "cycles apart")

        # Clear again: everything 0.
        start = self.cycle
        await self.regs.wr(D.REG_PERF_CTRL, 0x1)
        got = await self.perf()
        self.sb.expect(all(v == 0 for v in got.values()), f"counters after the clear: {got}")
        v3, s3, e3 = await self.timed_cycles()
        self.sb.expect(v3 <= e3 - start, f"PERF_CYCLES {v3} after a clear {e3 - start} cycles ago")
