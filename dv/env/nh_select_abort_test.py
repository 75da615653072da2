"""Base class of the tests that abort a job of SELECTs (the top-k and the
probability-mass variants).

A first job writes known lists into keep-list slots 0..3 (``set_up_slots``).
``aborted_selects`` submits a job whose body ends in SELECTs, sets
CTRL.abort a given number of cycles after the first SELECT is issued to
the SELECT engine and checks: ring 0 halted, STATUS idle, abort_req rose;
the SELECTs in flight at the abort (the test's rule, ``in_flight``); no
scratchpad write by the selector, the DMA or the vector unit after
abort_req (plus the grace of the memory check) until the engines are idle;
no completion record; the fault record and ring registers match the model
(SW_ABORT, the job's id); the memory image matches the model where it is
determined. After RING_CTRL.restart ``slots_out`` copies the slots out and
``check_slots`` requires that each holds either its old list or the
complete list of its select, never a mix, and that at least one still
holds its old list.
"""

import cocotb
from cocotb.triggers import FallingEdge

from env.nh_select_test import NhSelectTest
from env.nh_spad_write_monitor import NhSpadWriteMonitor
from model import nh_desc as D

OLD_HEAD_MASK = 0x5


class NhSelectAbortTest(NhSelectTest):
    """CTRL.abort while the SELECT engine works, and the slots after it."""

    async def watch_abort(self):
        edge = FallingEdge(self.dut.clk)
        while self.abort_rise is None:
            await edge
            if int(self.dut.u_top.abort_req.value):
                self.abort_rise = self.env.clocks.cycle - 1

    def old_lists(self):
        """The four known lists of the slots (one draw of the test's
        generator)."""
        t = self.cfg.max_tokens
        return [sorted(int(i) for i in self.rng.choice(t, 5 + s, replace=False))
                for s in range(4)]

    async def set_up_slots(self, job, old):
        """One job that writes the known lists ``old`` into slots 0..3."""
        body = [self.bytes_in(job, s, D.keep_slot(old[s], OLD_HEAD_MASK), self.slot_addr(s))
                for s in range(4)]
        await self.run_job(job, body)

    async def aborted_selects(self, job, body, delay, in_flight, tag="", of_job=""):
        """Submit job ``job`` of ``body``, set CTRL.abort ``delay`` cycles
        after the first SELECT's issue and check the abort (module
        docstring). ``in_flight(issued, done_before, rise)`` returns (ok,
        message) of the test's in-flight rule; ``tag`` starts and ``of_job``
        ends the failure messages. Returns the abort_req cycle."""
        spad_mon = NhSpadWriteMonitor(self.dut, self.env.clocks).start()
        self.abort_rise = None
        watcher = cocotb.start_soon(self.watch_abort())
        descs, rec = self.builder.job(job, body)
        self.model.abort_job(job, src=D.FLT_SW_ABORT)
        self.engines.clear()
        await self.submit(0, descs)
        eng = D.ENG_SELECT
        for _ in range(20000):
            if any(op == D.OP_SELECT for _, op in self.engines.issues[eng]):
                break
            await self.cycles(1)
        if delay:
            await self.cycles(delay)
        await self.regs.wr(D.REG_CTRL, 0x3)
        _, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"{tag}ring 0 state {state} after the abort")
        await self.wait_status_idle()
        idle = self.cycle
        await self.wait_quiet()
        watcher.cancel()
        self.model.run()
        rise = self.abort_rise
        self.sb.expect(rise is not None, f"{tag}abort_req never rose")
        rise = rise if rise is not None else idle
        issued = [c for c, op in self.engines.issues[eng] if op == D.OP_SELECT]
        spans = self.engines.spans(eng)
        done_before = [c for i, c, op, _ in spans if op == D.OP_SELECT and c < rise]
        self.logger.info(f"{tag}first SELECT issued at {issued[:1]}, abort_req at {rise} "
                         f"(delay {delay}), selects completed before it: {len(done_before)}")
        ok, message = in_flight(issued, done_before, rise)
        self.sb.expect(ok, message)
        late = spad_mon.after(rise + self.ABORT_GRACE, idle)
        self.sb.expect(not any(late.values()), f"{tag}scratchpad writes after the abort: "
                       + ", ".join(f"{c} {len(v)} (first {v[:1]})" for c, v in late.items() if v))
        spad_mon.stop()
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{tag}the aborted job wrote its completion record")
        await self.check_fault_record(f"fault record after the abort{of_job}")
        await self.check_ring_regs()
        self.check_memory(f"memory after the abort{of_job}")
        return rise

    async def slots_out(self, job):
        """One job that copies slots 0..3 out; their memory addresses."""
        outs = [self.slot_out(job, s, s) for s in range(4)]
        await self.run_job(job, [o[0] for o in outs])
        return [addr for _, addr in outs]

    def check_slots(self, addrs, old, new, tag="", keeps=False):
        """Each slot copied to ``addrs`` holds its old list (``old``, head
        mask 0x5) or its select's complete list (``new``, head mask 1), and
        at least one its old list; ``keeps`` adds the select's count to the
        messages."""
        still_old = 0
        for s, addr in enumerate(addrs):
            count, mask, zero, idx = self.read_slot_mem(addr)
            is_old = (count, mask, idx) == (len(old[s]), OLD_HEAD_MASK, old[s])
            is_new = (count, mask, idx) == (len(new[s]), 1, new[s])
            still_old += is_old
            note = f" (select keeps {len(new[s])})" if keeps else ""
            self.sb.expect(is_old or is_new, f"{tag}slot {s} after the abort holds neither its "
                           f"old list nor its select's list: COUNT {count}, HEAD_MASK "
                           f"{mask:#x}{note}")
        self.sb.expect(still_old > 0, f"{tag}every select completed: the abort stopped nothing")
