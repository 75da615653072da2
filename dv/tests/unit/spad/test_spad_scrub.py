"""Scrubber (scratchpad unit page, Scrubber). Single-bit errors injected in
eight consecutive words of the scrub walk (row 1, then row 2 as needed);
with scrub_interval 40 the scrubber must find each one, in walk order, with
an SBE event of client NH_SC_SCRUB, consecutive events at least 40 cycles
apart; the walk must reach them no sooner than interval x position. Later
client reads of those words return the data with no event: the scrubber
wrote the corrected word back. A double-bit error further on gives a DBE
event of the scrubber and stays poisoned for a client read. Then random
client traffic with the scrubber running at interval 0 must stay correct,
and clean words never raise a scrub event (the scoreboard checks every
scrub event against the reference word)."""

import pyuvm
from cocotb.triggers import ClockCycles

from model import nh_desc as D
from spad_base_test import SpadBaseTest
from spad_req import SpadReq

CONFIGS = ("smallcell", "macrocell")
SEED_SCRUB = 0x5C2B


@pyuvm.test()
class TestSpadScrub(SpadBaseTest):
    """Scrub correction, pacing, DBE report, scrubbing under traffic."""

    SEED = SEED_SCRUB
    CYCLE_LIMIT = 150_000
    INTERVAL = 40

    def walk_addr(self, pos):
        """Word address at position ``pos`` of the scrub walk {row, bank}."""
        return self.p.addr_of(pos % self.p.banks, pos // self.p.banks)

    async def inject(self, addr, bit0, bit1=0, double=False):
        await self.env.ctrl.arm(addr, bit0, bit1, double)
        await ClockCycles(self.dut.clk, 3)
        self.write("dma", 0, addr, self.rand_word())
        await self.wait_idle(extra=8)

    async def wait_scrub_events(self, count, limit):
        for _ in range(limit // 10):
            if len(self.sb.scrub_events) >= count:
                return
            await ClockCycles(self.dut.clk, 10)
        self.sb.error(f"{len(self.sb.scrub_events)} scrub events after {limit} cycles, "
                      f"expected {count}")

    async def body(self):
        p = self.p
        first = p.banks
        positions = list(range(first, first + 8))
        for k, pos in enumerate(positions):
            await self.inject(self.walk_addr(pos), int(self.rng.integers(0, 72)))
        dpos = first + 8 + 3
        await self.inject(self.walk_addr(dpos), 10, 60, True)
        # The injected words raise no event until read; start the walk.
        await self.env.ctrl.set_scrub(True, self.INTERVAL)
        enable = self.cycle()
        await self.wait_scrub_events(9, (dpos + 2) * (self.INTERVAL + 20) + 200)
        await self.env.ctrl.set_scrub(False)
        ev = self.sb.scrub_events
        got = [e[2] for e in ev[:8]]
        if got != [self.walk_addr(pos) for pos in positions]:
            self.sb.error(f"scrub SBE events for {[hex(a) for a in got]}, expected walk order")
        if [e[1] for e in ev[:9]] != ["sbe"] * 8 + ["dbe"]:
            self.sb.error(f"scrub event kinds {[e[1] for e in ev[:9]]}")
        for (c0, _, _), (c1, _, _) in zip(ev, ev[1:9]):
            if c1 - c0 < self.INTERVAL:
                self.sb.error(f"scrub events {c1 - c0} cycles apart, interval {self.INTERVAL}")
        if ev and ev[0][0] - enable < positions[0] * self.INTERVAL:
            self.sb.error(f"first scrub event {ev[0][0] - enable} cycles after enable, walk "
                          f"position {positions[0]} at interval {self.INTERVAL}")
        # Corrected words read clean; the double-bit word stays poisoned.
        await ClockCycles(self.dut.clk, 20)
        lanes = p.all_lanes()
        for k, pos in enumerate(positions + [dpos]):
            client, lane = lanes[k % len(lanes)]
            self.read(client, lane, self.walk_addr(pos), gap=2)
        await self.wait_idle(extra=20)
        client_events = [e for e in self.sb.events_seen if e[2] != D.SC_SCRUB]
        if len(client_events) != 1 or client_events[0][1] != "dbe":
            self.sb.error(f"client events after scrubbing: {client_events}")
        # Traffic with the scrubber at full rate.
        await self.env.ctrl.set_scrub(True, 0)
        pool = [int(a) for a in self.rng.choice(p.words, size=32, replace=False)]
        bad = self.walk_addr(dpos)
        pool = [a for a in pool if a != bad]
        for client, lane in lanes:
            for _ in range(150):
                addr = pool[int(self.rng.integers(0, len(pool)))]
                r = self.rng.random()
                gap = int(self.rng.integers(0, 8))
                if r < 0.5:
                    self.push(client, lane, SpadReq(False, addr, gap=gap))
                elif r < 0.8:
                    self.push(client, lane, SpadReq(True, addr, self.rand_word(), 0xFF, gap=gap))
                else:
                    self.push(client, lane, SpadReq(True, addr, self.rand_word(),
                                                    int(self.rng.integers(0, 0xFF)), gap=gap))
        await self.wait_idle(extra=30)
        await self.env.ctrl.set_scrub(False)
        await ClockCycles(self.dut.clk, 20)
