"""Error flood (scratchpad unit page, Fault events and error counters: no
event is lost): a single-bit error is stored in two words of every bank and
a double-bit error in one, then every lane streams reads of those words
with no gaps, mixed with reads and full writes of clean words. Every read
of a bad word must raise its own event (kind, client, address) with the
matching ecc pulse, none lost and none extra, while every response keeps
its exact latency and clean accesses stay correct."""

import pyuvm
from cocotb.triggers import ClockCycles

from spad_base_test import SpadBaseTest
from spad_req import SpadReq

CONFIGS = ("smallcell", "macrocell")
SEED_ECC_FLOOD = 0xF100D


@pyuvm.test()
class TestSpadEccFlood(SpadBaseTest):
    """Streaming reads of erroneous words: every event counted."""

    SEED = SEED_ECC_FLOOD
    CYCLE_LIMIT = 150_000
    PER_LANE = 120

    async def body(self):
        p = self.p
        bad = []
        for bank in range(p.banks):
            for row, double in ((40, False), (41, False), (42, True)):
                addr = p.addr_of(bank, row)
                bit = int(self.rng.integers(0, 72))
                await self.env.ctrl.arm(addr, bit, (bit + 9) % 72, double)
                await ClockCycles(self.dut.clk, 3)
                self.write("dma", 0, addr, self.rand_word())
                await self.wait_idle(extra=6)
                bad.append(addr)
        clean = [p.addr_of(b, 60 + r) for b in range(p.banks) for r in range(3)]
        for client, lane in p.all_lanes():
            for _ in range(self.PER_LANE):
                if self.rng.random() < 0.7:
                    req = SpadReq(False, bad[int(self.rng.integers(0, len(bad)))])
                elif self.rng.random() < 0.5:
                    req = SpadReq(False, clean[int(self.rng.integers(0, len(clean)))])
                else:
                    req = SpadReq(True, clean[int(self.rng.integers(0, len(clean)))],
                                  self.rand_word())
                self.push(client, lane, req)
        start = self.cycle()
        await self.wait_idle(extra=200)
        reads = sum(1 for g in self.sb.grant_log if not g[3].write and g[3].addr in bad)
        events = sum(1 for e in self.sb.events_seen if e[0] > start)
        self.logger.info(f"{reads} reads of bad words, {events} events, "
                         f"{self.cycle() - start} cycles")
        if reads != events:
            self.sb.error(f"{reads} reads of bad words and {events} events")
