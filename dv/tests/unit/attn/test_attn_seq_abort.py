"""Abort in each phase of a command: during the slot header and parameter
reads, during the column record writes, in pass 1 (after K(1) was
issued), in pass 2 (after P2 of the unflagged heads was issued), during
the refetch queue (after the first low-plane fetch was issued) and while
a QK^T is held by the array. Checks: no offer from the cycle
abort_req rises (the valid is gated in that cycle) and none taken, no
scratchpad request granted, att_own low from the next cycle, quiesced
high within NH_SPAD_RD_LAT + 1 cycles and low the cycle after abort_req
falls, no completion and no fault event; then a command runs clean."""

import pyuvm

from attn_base_test import AttnBaseTest

SEED_ATTN_SEQ_ABORT = 0xA825


@pyuvm.test()
class TestAttnSeqAbort(AttnBaseTest):
    """abort_req in each phase."""

    SEED = SEED_ATTN_SEQ_ABORT
    CYCLE_LIMIT = 200_000
    NEED_COVER = ("abort with a read outstanding",)

    async def clean(self, n):
        rc = max(self.p.array_rows, 8)
        desc = self.attn_desc(h=2, d=16, t=2 * rc + 3, job=0x60 + n, nibble=True)
        await self.run_ok(desc, f"clean after abort {n}", param=self.random_param(True),
                          flags=0b01)

    async def body(self):
        p = self.p
        rc = max(p.array_rows, 8)
        h = p.max_heads
        nc = 4
        desc = self.attn_desc(h=h, d=16, t=nc * rc, nibble=True, slot=0, kl_tokens=True,
                              job=0x50)
        idx = self.random_keep(nc * rc, nc * rc - 2)
        par = self.random_param(True)
        points = [
            ("header reads", lambda b: b.spad.reads),
            ("record writes", lambda b: b.spad.writes),
            ("pass 1", lambda b: ("K", 1) in b.subs),
            ("pass 2", lambda b: ("P2U",) in b.subs),
            ("refetch", lambda b: ("KL", 0, 0) in b.subs),
        ]
        for n, (what, cond) in enumerate(points):
            await self.abort_when(desc, cond, what, param=par, indices=idx, flags=0b1)
            await self.clean(n)
        # A QK^T held by the array for thousands of cycles: the abort comes
        # while the sequencer waits on outstanding sub-commands.
        await self.abort_when(desc, lambda b: ("A", 0) in b.subs and b.cycle > b.subs[
            ("A", 0)]["issue"] + 200, "sub-command outstanding", param=par, indices=idx,
                              flags=0b1, latency={("A", 0): 5000})
        await self.clean(len(points))
