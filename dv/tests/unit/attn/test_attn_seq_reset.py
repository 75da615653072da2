"""Reset under traffic: rst rises in the middle of a command (during the
header reads, in pass 1, in pass 2 and in the refetch queue, with
sub-commands outstanding in the stubs). After reset the sequencer offers
nothing, owns no engine, is not busy and does not complete, and the next
command runs clean (no state survives the reset)."""

import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge

from attn_base_test import AttnBaseTest

SEED_ATTN_SEQ_RESET = 0xA847
QUIET = 40


@pyuvm.test()
class TestAttnSeqReset(AttnBaseTest):
    """rst in each phase of a command."""

    SEED = SEED_ATTN_SEQ_RESET
    CYCLE_LIMIT = 200_000

    async def body(self):
        p = self.p
        rc = max(p.array_rows, 8)
        h = p.max_heads
        b = self.bench
        points = [
            ("header reads", lambda b: b.spad.reads),
            ("pass 1", lambda b: ("A", 1) in b.subs),
            ("pass 2", lambda b: ("P2U",) in b.subs),
            ("refetch", lambda b: ("LA", 0, 0) in b.subs),
        ]
        for n, (what, cond) in enumerate(points):
            desc = self.attn_desc(h=h, d=32, t=4 * rc + 1, nibble=True, job=0x70 + n)
            await self.run_attn(desc, param=self.random_param(True), flags=0b1, check=False,
                                expect="abort", what=what)
            for _ in range(20_000):
                await FallingEdge(self.dut.clk)
                if cond(b):
                    break
            else:
                self.expect(False, f"{what}: the reset point was never reached")
            await b.reset()
            b.clear_logs()
            b.plan = None
            await ClockCycles(self.dut.clk, QUIET)
            self.expect(not b.issues and b.cur_offer is None,
                        f"{what}: sub-commands offered after the reset: {b.issues[:2]}")
            self.expect(not b.spad.writes and not b.spad.reads,
                        f"{what}: scratchpad accesses after the reset")
            self.expect(not b.cpls and not b.faults,
                        f"{what}: completion {b.cpls} or events {b.faults} after the reset")
            self.expect(all(o == 0 for _, o in b.own), f"{what}: att_own {b.own} after reset")
            self.expect(not int(self.dut.busy.value), f"{what}: busy after the reset")
            self.cover[what] += 1
            # The clean command has no NIBBLE: the refetch fields are the
            # nibble test's; a stale refetch queue would show here as
            # unexpected sub-commands.
            clean = self.attn_desc(h=2, d=16, t=2 * rc + 3, slot=0, kl_tokens=True,
                                   job=0x78 + n)
            await self.run_ok(clean, f"clean after reset {n}", param=self.random_param(False),
                              indices=self.random_keep(2 * rc + 3, 2 * rc))
