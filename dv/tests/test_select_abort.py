"""Software abort during a select.

A first job writes known lists into keep-list slots 0..3. A second job
clears the tables, adds random scores and runs four SELECTs into the four
slots; software sets CTRL.abort as soon as the first SELECT is issued to
the selector. Checks: the first SELECT was in flight (issued, not
completed) when abort_req rose; no scratchpad write by the selector, the
DMA or the vector unit after abort_req (plus the grace of the memory
check) until the engines are idle; ring 0 halted, no completion record,
the fault record matches the model (SW_ABORT, the job's id). After
RING_CTRL.restart a third job copies the slots out: each holds either its
old list or the complete list of its select (computed here), never a mix,
and at least one still holds its old list. A fourth job clears the tables
and selects again, and matches the model.
"""

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge

from env.nh_select_test import NhSelectTest, rank_select
from env.nh_spad_write_monitor import NhSpadWriteMonitor
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_SEL_ABORT = 0xAB5E


@pyuvm.test()
class TestSelectAbort(NhSelectTest):
    """CTRL.abort while the selector works."""

    SEED = SEED_SEL_ABORT
    CYCLE_LIMIT = 300_000

    async def watch_abort(self):
        edge = FallingEdge(self.dut.clk)
        while self.abort_rise is None:
            await edge
            if int(self.dut.u_top.abort_req.value):
                self.abort_rise = self.env.clocks.cycle - 1

    async def body(self):
        cfg, rng = self.cfg, self.rng
        t = cfg.max_tokens
        old = [sorted(int(i) for i in rng.choice(t, 5 + s, replace=False)) for s in range(4)]
        body = [self.bytes_in(0xF0, s, D.keep_slot(old[s], 0x5), self.slot_addr(s))
                for s in range(4)]
        await self.run_job(0xF0, body)
        self.check_all("memory after the slot set-up")

        spad_mon = NhSpadWriteMonitor(self.dut, self.env.clocks).start()
        self.abort_rise = None
        watcher = cocotb.start_soon(self.watch_abort())
        job = 0xF1
        scores = rng.random(t).astype(np.float32)
        ks = [t // 2, t // 3, t // 5, 7]
        body = [D.imp_clear(job, t, 1, 0), self.f32_in(job, 0, scores, 0x000), D.fence(job),
                D.imp_add(job, 0x000, 0, t)]
        body += [D.select(job, s, ks[s]) for s in range(4)]
        descs, rec = self.builder.job(job, body)
        self.model.abort_job(job, src=D.FLT_SW_ABORT)
        self.engines.clear()
        await self.submit(0, descs)
        sel = D.ENG_SELECT
        for _ in range(20000):
            if any(op == D.OP_SELECT for _, op in self.engines.issues[sel]):
                break
            await self.cycles(1)
        await self.regs.wr(D.REG_CTRL, 0x3)
        cons, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the abort")
        await self.wait_status_idle()
        idle = self.cycle
        await self.wait_quiet()
        watcher.cancel()
        self.model.run()
        rise = self.abort_rise
        self.sb.expect(rise is not None, "abort_req never rose")
        rise = rise if rise is not None else idle
        issued = [c for c, op in self.engines.issues[sel] if op == D.OP_SELECT]
        spans = self.engines.spans(sel)
        done_before = [c for i, c, op, _ in spans if op == D.OP_SELECT and c < rise]
        self.sb.expect(bool(issued) and issued[0] < rise and len(done_before) == 0,
                       f"the first SELECT was not in flight at the abort (issued {issued}, "
                       f"completed before it {done_before}, abort_req at {rise})")
        late = spad_mon.after(rise + self.ABORT_GRACE, idle)
        self.sb.expect(not any(late.values()), "scratchpad writes after the abort: "
                       + ", ".join(f"{c} {len(v)} (first {v[:1]})" for c, v in late.items() if v))
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       "the aborted job wrote its completion record")
        await self.check_fault_record("fault record after the abort")
        await self.check_ring_regs()
        self.check_memory("memory after the abort")

        await self.clear_faults()
        await self.restart_ring(0)
        job = 0xF2
        outs = [self.slot_out(job, s, s) for s in range(4)]
        await self.run_job(job, [o[0] for o in outs])
        cand = [True] * t
        kept = []
        for s in range(4):
            new = rank_select(scores.view(np.uint32), cand, ks[s])
            cand = [i in new for i in range(t)]
            kept.append(new)
        still_old = 0
        for s, (_, addr) in enumerate(outs):
            count, mask, zero, idx = self.read_slot_mem(addr)
            is_old = (count, mask, idx) == (len(old[s]), 0x5, old[s])
            is_new = (count, mask, idx) == (len(kept[s]), 1, kept[s])
            still_old += is_old
            self.sb.expect(is_old or is_new, f"slot {s} after the abort holds neither its old "
                           f"list nor its select's list: COUNT {count}, HEAD_MASK {mask:#x}")
        self.sb.expect(still_old > 0, "every select completed: the abort stopped nothing")

        job = 0xF3
        body = [D.imp_clear(job, t, 1, 0), self.f32_in(job, 0, scores, 0x000), D.fence(job),
                D.imp_add(job, 0x000, 0, t), D.select(job, 0, ks[0])]
        d0, a0 = self.slot_out(job, 1, 0, fence=True)
        await self.run_job(job, body + [d0])
        self.expect_slot(a0, kept[0], 1, "select after the restart")
        self.check_all("memory after the restart")
        spad_mon.stop()
