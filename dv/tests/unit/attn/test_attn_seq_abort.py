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
from cocotb.triggers import ClockCycles, FallingEdge

from attn_base_test import AttnBaseTest
from model import nh_desc as D

SEED_ATTN_SEQ_ABORT = 0xA825
HOLD = 24


@pyuvm.test()
class TestAttnSeqAbort(AttnBaseTest):
    """abort_req in each phase."""

    SEED = SEED_ATTN_SEQ_ABORT
    CYCLE_LIMIT = 200_000
    NEED_COVER = ("abort with a read outstanding",)

    async def abort_when(self, desc, cond, what, **kw):
        b = self.bench
        plan, start, _, _ = await self.run_attn(desc, what=what, check=False, expect="abort",
                                                **kw)
        for _ in range(20_000):
            await FallingEdge(self.dut.clk)
            if cond(b):
                break
        else:
            self.expect(False, f"{what}: the abort point was never reached")
        b.abort = 1
        while b.abort_rise is None or b.abort_rise < start:
            await FallingEdge(self.dut.clk)
        rise = b.abort_rise
        await ClockCycles(self.dut.clk, HOLD)
        b.abort = 0
        await ClockCycles(self.dut.clk, 6)
        fall = b.abort_fall
        self.cover[what] += 1
        late = [(c, k) for c, e, k, w in b.issues if c >= rise]
        self.expect(not late, f"{what}: sub-commands taken after abort_req rose at {rise}: "
                    f"{late[:3]}")
        self.expect(not b.offers_in_abort, f"{what}: offers while abort_req was high at "
                    f"{b.offers_in_abort[:3]}")
        spad = [c for c, *_ in b.spad.writes if c >= rise] + [c for c, _ in b.spad.reads
                                                                if c >= rise]
        self.expect(not spad, f"{what}: scratchpad accesses after abort_req rose: {spad[:3]}")
        own = [o for c, o in b.own if c <= rise + 1]
        self.expect(own and own[-1] == 0, f"{what}: att_own {own[-1:]} the cycle after "
                    "abort_req rose")
        q = [c for c in b.quiesced if c >= rise]
        # abort_req driven in cycle ``rise`` is seen at the edge that ends it;
        # quiesced, a register, is seen one cycle after the edge that sets it.
        self.expect(q and q[0] <= rise + 1 + D.SPAD_RD_LAT + 1,
                    f"{what}: quiesced first at {q[:1]}, abort_req rose at {rise}")
        reads = [c for c, _ in b.spad.reads if c < rise]
        if reads and q:
            # A read granted in cycle g is answered in cycle g + NH_SPAD_RD_LAT;
            # quiesced may rise only after that.
            self.expect(q[0] >= reads[-1] + D.SPAD_RD_LAT + 1,
                        f"{what}: quiesced at {q[0]} before the read granted at {reads[-1]} "
                        "was answered")
            self.cover["abort with a read outstanding"] += reads[-1] + D.SPAD_RD_LAT >= rise
        self.expect(not [c for c in b.quiesced if c > fall],
                    f"{what}: quiesced after abort_req fell at {fall}")
        self.expect(not b.cpls, f"{what}: completion {b.cpls} of an aborted command")
        self.expect(not b.faults, f"{what}: fault events {b.faults} of an aborted command")
        self.expect(not int(self.dut.busy.value), f"{what}: busy after the abort")
        self.logger.info(f"{what}: abort at {rise - start} cycles, {len(b.issues)} issued")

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
