"""Response latency: isolated reads on every lane, and reads granted the
cycle after a write to the same word from another lane, must return exactly
NH_SPAD_RD_LAT cycles after the grant (the scoreboard checks the cycle of
every response and that no response comes at any other time); the data of a
read right after a full or partial write is the new data."""

import pyuvm

from spad_base_test import SpadBaseTest

CONFIGS = ("smallcell", "macrocell")
SEED_LATENCY = 0x1A7


@pyuvm.test()
class TestSpadLatency(SpadBaseTest):
    """Read latency exactly NH_SPAD_RD_LAT; read right after write."""

    SEED = SEED_LATENCY
    CYCLE_LIMIT = 40_000

    async def body(self):
        lanes = self.p.all_lanes()
        # Isolated reads, one lane at a time.
        for client, lane in lanes:
            for _ in range(4):
                self.read(client, lane, int(self.rng.integers(0, self.p.words)), gap=7)
            await self.wait_idle()
        # Write on one lane, read of the same word on another lane one cycle
        # later (both requests reach an idle bank, so the grants are one
        # cycle apart).
        for i in range(40):
            wc, wl = lanes[i % len(lanes)]
            rc, rl = lanes[(i + 1 + i // len(lanes)) % len(lanes)]
            if (rc, rl) == (wc, wl):
                rc, rl = lanes[(i + 2) % len(lanes)]
            addr = int(self.rng.integers(0, self.p.words))
            mask = 0xFF if i % 2 == 0 else int(self.rng.integers(1, 0xFF))
            self.write(wc, wl, addr, self.rand_word(), mask)
            self.read(rc, rl, addr, gap=1)
            await self.wait_idle(extra=8)
            log = [g for g in self.sb.grant_log if g[3].addr == addr][-2:]
            if len(log) != 2 or log[1][0] - log[0][0] != 1 or not log[0][3].write:
                self.sb.error(f"write/read pair on {addr:#x} not granted back to back: "
                              f"{[(g[0], g[1], g[2]) for g in log]}")
