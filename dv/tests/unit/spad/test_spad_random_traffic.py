"""Random traffic on every lane of every client: reads, full writes and
partial writes (random byte masks, the empty mask included) over a small
address pool, so that lanes collide on banks and on words, with random idle
gaps. Every read is checked against the reference in grant order, with its
latency; no ECC event may occur."""

import pyuvm

from spad_base_test import SpadBaseTest
from spad_req import SpadReq

CONFIGS = ("smallcell", "macrocell")
SEED_RANDOM_TRAFFIC = 0x5A11


@pyuvm.test()
class TestSpadRandomTraffic(SpadBaseTest):
    """Random reads, full and partial writes on all lanes with a scoreboard."""

    SEED = SEED_RANDOM_TRAFFIC
    CYCLE_LIMIT = 200_000
    PER_LANE = 400

    async def body(self):
        pool = [int(a) for a in self.rng.choice(self.p.words, size=48, replace=False)]
        # A few hot words take a quarter of the accesses.
        hot = pool[:4]
        for client, lane in self.p.all_lanes():
            for _ in range(self.PER_LANE):
                addr = hot[int(self.rng.integers(0, 4))] if self.rng.random() < 0.25 else \
                    pool[int(self.rng.integers(0, len(pool)))]
                kind = self.rng.random()
                gap = int(self.rng.integers(0, 4)) if self.rng.random() < 0.3 else 0
                if kind < 0.45:
                    req = SpadReq(False, addr, gap=gap)
                elif kind < 0.75:
                    req = SpadReq(True, addr, self.rand_word(), 0xFF, gap=gap)
                else:
                    mask = int(self.rng.integers(0, 0xFF))
                    req = SpadReq(True, addr, self.rand_word(), mask, gap=gap)
                self.push(client, lane, req)
        await self.wait_idle()
        # Read back the whole pool.
        for i, addr in enumerate(pool):
            self.read("dma", i % self.p.lanes["dma"], addr)
        await self.wait_idle()
        assert self.sb.reads_checked > 0
        if self.sb.events_expected or self.sb.events_seen:
            self.sb.error("ECC event without injection")
