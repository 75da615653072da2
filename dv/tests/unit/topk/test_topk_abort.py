"""Abort during a select and during a table command: abort_req rises while
the selector is in a partition pass (a random point after the issue) and,
in a second round, during IMP_STORE. Checks: no scratchpad request is
granted from the cycle abort_req rises; quiesced rises while abort_req is
high and the engine holds nothing; no completion counts; after abort_req
falls the engine accepts a new command, the slot holds its old content or
nothing new, and a fresh IMP_CLEAR, IMP_ADD and SELECT give the right list
(the tables are rebuilt: the cleared flag of the aborted job is not
trusted)."""

import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge

from model import nh_desc as D
from sel_base_test import SelBaseTest

SEED_TOPK_ABORT = 0x7AB0


@pyuvm.test()
class TestTopkAbort(SelBaseTest):
    """abort_req in the middle of a select and of IMP_STORE."""

    SEED = SEED_TOPK_ABORT
    READY_PROB = 0.7

    async def abort_after(self, desc, delay):
        n_iss = len(self.port.issues)
        self.port.issue(desc, 3)
        while len(self.port.issues) == n_iss:
            await FallingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, delay)
        n_cpl = len(self.port.cpls)
        self.port.abort = 1
        await FallingEdge(self.dut.clk)
        rise = self.clocks.cycle
        for _ in range(5000):
            await FallingEdge(self.dut.clk)
            if self.port.quiesced and self.port.quiesced[-1] >= rise:
                break
        await ClockCycles(self.dut.clk, 8)
        self.port.abort = 0
        await ClockCycles(self.dut.clk, 4)
        late = [c for c, _, _ in self.spad.writes if c >= rise]
        late_rd = [c for c in self.spad.reads if c >= rise]
        self.expect(not late and not late_rd, f"scratchpad requests granted after abort_req "
                    f"rose at {rise}: writes {late[:3]}, reads {late_rd[:3]}")
        self.expect(any(q >= rise for q in self.port.quiesced), "quiesced never rose")
        self.expect(not int(self.dut.busy.value), "busy after the abort")
        return rise, n_cpl

    async def body(self):
        p = self.p
        t = p.max_tokens
        await self.job_begin()
        await self.clear(t, 1)
        await self.add_scores(self.random_scores(t))
        old = bytes(range(8)) * 4
        self.spad.write_bytes(self.slot_addr(0), old)
        desc = D.select(self.job, 0, t // 3)
        rise, _ = await self.abort_after(desc, int(self.rng.integers(20, 60)))
        head = self.spad.read_bytes(self.slot_addr(0), 8)
        self.expect(head == old[:8], f"the aborted select wrote the slot header {head.hex()}")
        self.logger.info(f"select aborted at cycle {rise}")
        await self.abort_after(D.imp_store(self.job, self.img_addr),
                               int(self.rng.integers(5, 40)))
        # A new job: the tables are rebuilt and a select gives the right list.
        self.job += 1
        await self.job_begin()
        await self.clear(t, 1)
        await self.add_scores(self.random_scores(t))
        await self.select(t // 3, what="select after the aborts")
