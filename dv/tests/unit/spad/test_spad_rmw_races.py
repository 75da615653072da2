"""Read-modify-write and forwarding races (scratchpad unit page, Ordering
and forwarding): an access X on one lane and an access Y on a lane of
another client to the same word, Y presented d = 1, 2, 3 or 4 cycles after
X, for every pair of X in (partial, full) and Y in (read, partial, full),
each followed by a read of a third client; the grant distance is checked
so the race really happened. Then storms: every lane issues partial writes
with different byte masks to one word at once (granted back to back by the
arbiter), mixed with reads right after, and a final read; no update may be
lost and every read returns the newest data in grant order."""

import pyuvm

from spad_base_test import SpadBaseTest
from spad_req import SpadReq

CONFIGS = ("smallcell", "macrocell")
SEED_RMW_RACES = 0x3A3


@pyuvm.test()
class TestSpadRmwRaces(SpadBaseTest):
    """Forwarding cases of the ordering table and partial-write storms."""

    SEED = SEED_RMW_RACES
    CYCLE_LIMIT = 120_000

    def make(self, kind, addr, gap=0):
        if kind == "read":
            return SpadReq(False, addr, gap=gap)
        if kind == "full":
            return SpadReq(True, addr, self.rand_word(), 0xFF, gap=gap)
        return SpadReq(True, addr, self.rand_word(), int(self.rng.integers(0, 0xFF)), gap=gap)

    async def body(self):
        lanes = self.p.all_lanes()
        n = 0
        for _ in range(2):
            for xk in ("partial", "full"):
                for yk in ("read", "partial", "full"):
                    for d in (1, 2, 3, 4):
                        addr = self.p.addr_of(n % self.p.banks, 20 + n)
                        n += 1
                        xl = lanes[n % len(lanes)]
                        yl = lanes[(n + 1) % len(lanes)]
                        rl = lanes[(n + 2) % len(lanes)]
                        # Make the word's old value random first.
                        self.push(*xl, self.make("full", addr))
                        await self.wait_idle(extra=8)
                        start = len(self.sb.grant_log)
                        x = self.make(xk, addr)
                        y = self.make(yk, addr, gap=d)
                        self.push(*xl, x)
                        self.push(*yl, y)
                        self.push(*rl, self.make("read", addr, gap=12))
                        await self.wait_idle(extra=10)
                        g = {id(e[3]): e[0] for e in self.sb.grant_log[start:]}
                        dist = g[id(y)] - g[id(x)]
                        want = 4 if (xk == "partial" and d == 3) else d
                        if dist != want:
                            self.sb.error(f"X {xk} / Y {yk} d={d}: grants {dist} cycles "
                                          f"apart, expected {want}")
        # Storms on a few words, all lanes at once.
        for s in range(30):
            word = self.p.addr_of(s % self.p.banks, 300 + s % 7)
            for i, (client, lane) in enumerate(lanes):
                self.push(client, lane, self.make("partial", word))
                if self.rng.random() < 0.5:
                    self.push(client, lane, self.make("read", word))
                if self.rng.random() < 0.1:
                    self.push(client, lane, self.make("full", word))
            await self.wait_idle(extra=int(self.rng.integers(0, 6)))
        await self.wait_idle(extra=10)
        for s in range(7 * self.p.banks):
            self.read("sel", 0, self.p.addr_of(s % self.p.banks, 300 + s % 7))
