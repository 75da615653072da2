"""Init sweep: every lane requests from the first cycle after reset; no grant
may come before spad_init_done, which must rise exactly ROWS cycles after
the first cycle with rst low (scratchpad unit page, Zero sweep). Then every
word of the scratchpad is read on all lanes and must be zero with no ECC
event (the zero code word is valid)."""

import pyuvm

from spad_base_test import SpadBaseTest

CONFIGS = ("smallcell", "macrocell")
SEED_INIT_SWEEP = 0x1217


@pyuvm.test()
class TestSpadInitSweep(SpadBaseTest):
    """No grant before spad_init_done; init time; all words read zero."""

    SEED = SEED_INIT_SWEEP
    CYCLE_LIMIT = 60_000

    async def start_body(self):
        # Requests are pending while the sweep runs.
        lanes = self.p.all_lanes()
        for i, (client, lane) in enumerate(lanes):
            self.read(client, lane, int(self.rng.integers(0, self.p.words)))
            self.write(client, lane, int(self.rng.integers(0, self.p.words)), self.rand_word())
        await self.wait_init()

    async def body(self):
        init_cycle = self.env.ctrl.init_done_cycle
        expected = self.reset_release_cycle + self.p.rows
        if init_cycle != expected:
            self.sb.error(f"spad_init_done rose in cycle {init_cycle}, expected "
                          f"{expected} (reset released in {self.reset_release_cycle}, "
                          f"ROWS {self.p.rows})")
        await self.wait_idle()
        first = min(g[0] for g in self.sb.grant_log) if self.sb.grant_log else None
        if first is None or first < init_cycle:
            self.sb.error(f"first grant in cycle {first}, spad_init_done in {init_cycle}")
        # Those early writes were checked by the scoreboard; now sweep-read
        # every word, spread over all lanes, each lane walking its own banks.
        self.sb.log_grants = False
        written = {g[3].addr for g in self.sb.grant_log if g[3].write}
        lanes = self.p.all_lanes()
        for addr in range(self.p.words):
            client, lane = lanes[self.p.bank_of(addr) % len(lanes)]
            self.read(client, lane, addr)
        await self.wait_idle(extra=2 * self.p.rd_lat)
        nonzero = [a for a in range(self.p.words) if a not in written
                   and self.sb.ref.data.get(a, 0) != 0]
        assert not nonzero
        assert self.sb.reads_checked >= self.p.words
        if self.sb.events_seen:
            self.sb.error(f"{len(self.sb.events_seen)} ECC events on zero words")
