"""Throughput. (1) Every lane streams reads and full writes to a bank of its
own: every request must be granted in the cycle it is presented (no lane
waits for an access to a different bank, one access per bank per cycle).
(2) One lane streams partial writes to one bank: grants in cycles t, t+1,
t+2, none in t+3..t+5, again from t+6 (two RAM cycles per partial write,
scratchpad unit page, RAM port schedule)."""

import pyuvm

from spad_base_test import SpadBaseTest
from spad_req import SpadReq

CONFIGS = ("smallcell", "macrocell")
SEED_THROUGHPUT = 0x7B0


@pyuvm.test()
class TestSpadThroughput(SpadBaseTest):
    """Full throughput on distinct banks; half throughput for partial writes."""

    SEED = SEED_THROUGHPUT
    CYCLE_LIMIT = 60_000
    STREAM = 200

    async def body(self):
        lanes = self.p.all_lanes()[: self.p.banks]
        for i, (client, lane) in enumerate(lanes):
            for k in range(self.STREAM):
                addr = self.p.addr_of(i, k % self.p.rows)
                write = self.rng.random() < 0.4
                self.push(client, lane, SpadReq(write, addr, self.rand_word()))
        await self.wait_idle()
        for client, lane in lanes:
            cycles = [g[0] for g in self.sb.grant_log if (g[1], g[2]) == (client, lane)]
            span = cycles[-1] - cycles[0] + 1
            if len(cycles) != self.STREAM or span != self.STREAM:
                self.sb.error(f"{client}{lane}: {len(cycles)} grants over {span} cycles, "
                              f"expected {self.STREAM} in {self.STREAM}")
        await self.wait_idle(extra=10)
        # Partial-write stream on one lane.
        start = len(self.sb.grant_log)
        n = 60
        client, lane = lanes[0]
        for k in range(n):
            addr = self.p.addr_of(1, k)
            self.write(client, lane, addr, self.rand_word(), int(self.rng.integers(0, 0xFF)))
        await self.wait_idle()
        cycles = [g[0] for g in self.sb.grant_log[start:]]
        deltas = [b - a for a, b in zip(cycles, cycles[1:])]
        expected = [(4 if (i % 3) == 2 else 1) for i in range(n - 1)]
        if deltas != expected:
            self.sb.error(f"partial-write grant spacing {deltas[:12]}..., expected "
                          f"{expected[:12]}...")
        self.logger.info(f"{n} partial writes granted over {cycles[-1] - cycles[0] + 1} cycles")
        # Reads of everything written, checked by the scoreboard.
        for k in range(n):
            self.read(client, lane, self.p.addr_of(1, k))
