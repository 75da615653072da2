"""Base class of the ATTN abort tests: a reference run that finds the cycles
of each phase of a command (the first high-plane K read of pass 1, the first
low-plane read of the refetch, the first V read of pass 2 and PV, nine
tenths of the command for the tail), then jobs aborted by software or by
their deadline at each of those points, each checked against the model
(fault record, no write of the job after the abort request, STATUS idle,
ring state; in the ``OUTSTANDING_PHASES`` a read burst of the command
outstanding at the abort request) and followed by a normal job. A test
gives ``new_case`` (a placed case; with NIBBLE one whose threshold flags
every row) and the ``PHASES`` it aborts in; ``job_body`` is the
IMP_CLEAR, the command and its output copies."""

import cocotb
from cocotb.triggers import FallingEdge

from env.nh_attn_test import NhAttnTest
from model import nh_desc as D

PHASES = ("pass 1", "refetch", "pass 2", "tail")


class NhAttnAbortTest(NhAttnTest):
    """Abort and deadline during each phase of an ATTN command."""

    PHASES = PHASES
    # Phases whose aborts must find at least one read burst of the command's
    # K, low plane or V outstanding at the abort request.
    OUTSTANDING_PHASES = ()

    def new_case(self):
        raise NotImplementedError

    def command_descs(self, job, c):
        """The command's descriptors (Q, parameters, slot, the ATTN)."""
        return self.attn_descs(job, c)

    def command_outputs(self, job, c):
        return self.outputs_out(job, c)

    def job_body(self, job, c):
        """IMP_CLEAR, the ATTN and its output copies; also the (lo, hi)
        memory ranges of the copies."""
        body = [D.imp_clear(job, c.t, c.h, 0)] + self.command_descs(job, c)
        body += self.command_outputs(job, c)
        return body, list(self.out_ranges)

    async def watch_abort(self):
        edge = FallingEdge(self.dut.clk)
        while self.abort_rise is None:
            await edge
            if int(self.dut.u_top.abort_req.value):
                self.abort_rise = self.env.clocks.cycle - 1

    def first_ar(self, start, lo, hi):
        for b in self.mem.rd_log[start:]:
            if lo <= b["addr"] < hi:
                return b["ar_cycle"]
        return None

    async def wait_ar(self, start, lo, hi, limit=200_000):
        t0 = self.cycle
        while self.first_ar(start, lo, hi) is None and self.cycle - t0 < limit:
            await self.cycles(2)

    def ranges(self, c):
        """(lo, hi) byte ranges of K, the low plane and V in memory."""
        return {"pass 1": (c.k_mem, c.k_mem + c.t * c.k_ts),
                "refetch": (c.klo_mem, c.klo_mem + c.t * c.k_ts),
                "pass 2": (c.v_mem, c.v_mem + c.t * c.h * c.dim)}

    def open_reads(self, c, first_rd, cycle):
        """Read bursts (from ``first_rd`` of the read log on) of the case's
        K, low plane or V whose address was taken by ``cycle`` and whose
        last beat came after it."""
        spans = list(self.ranges(c).values())
        spans.append((c.v_mem, c.v_mem + c.t * c.h * c.dim))
        return sum(1 for b in self.mem.rd_log[first_rd:]
                   if any(lo <= b["addr"] < hi for lo, hi in spans)
                   and b["ar_cycle"] <= cycle and (b["last_r"] is None or b["last_r"] > cycle))

    def phase_marks(self, c, first_rd, start):
        """Cycles of the phases' first events in a run that started at
        cycle ``start`` (reads from ``first_rd`` of the read log on): the
        first read burst of each memory range."""
        return {p: self.first_ar(first_rd, *r) for p, r in self.ranges(c).items()}

    async def wait_phase(self, c, phase, first_rd, start):
        """Until the phase's first event of the run started at ``start``."""
        await self.wait_ar(first_rd, *self.ranges(c)[phase])

    async def reference(self, job):
        """Cycles of each phase from the job's start (JOB_BEGIN issue),
        measured on an un-aborted run; None when it fails."""
        c = self.new_case()
        body, _ = self.job_body(job, c)
        descs, rec = self.builder.job(job, body)
        first_rd = len(self.mem.rd_log)
        self.engines.clear()
        t0 = self.cycle
        await self.submit(0, descs)
        ok = await self.wait_done(job, rec, "the reference run")
        if not ok:
            return None
        count = int.from_bytes(self.mem.read_bytes(rec + 8, 8), "little")
        rec_aw = self.record_write_cycle(rec)
        start = rec_aw - count
        spans = self.engines.spans(D.ENG_ATTN)
        marks = self.phase_marks(c, first_rd, t0)
        if spans:
            issue, done = spans[-1][0], spans[-1][1]
            marks["tail"] = issue + (done - issue) * 9 // 10
        self.logger.info(f"reference: job start {start}, marks {marks}, ATTN spans {spans}")
        if any(v is None for v in marks.values()) or len(marks) < len(self.PHASES):
            self.sb.expect(False, f"reference run: a phase was not seen: {marks}")
            return None
        return {p: v - start for p, v in marks.items()}

    async def wait_done(self, job, rec, what):
        _, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        if state == D.RING_ST_HALTED:
            flt = await self.fault_record()
            self.sb.expect(False, f"{what}: ring 0 halted, fault record {flt}")
            return False
        self.check_record(rec, job, D.ST_OK)
        self.check_all(f"memory after {what}")
        return True

    async def aborted_job(self, job, phase, offsets, deadline):
        c = self.new_case()
        body, dsts = self.job_body(job, c)
        descs, rec = self.builder.job(job, body, deadline=offsets[phase] if deadline else 0)
        dsts.append((rec, rec + D.REC_BYTES))
        self.model.abort_job(job, src=D.FLT_DEADLINE if deadline else D.FLT_SW_ABORT)
        self.abort_rise = None
        watcher = cocotb.start_soon(self.watch_abort())
        first_rd = len(self.mem.rd_log)
        t0 = self.cycle
        await self.submit(0, descs)
        kind = "deadline" if deadline else "software abort"
        if not deadline:
            if phase == "tail":
                await self.cycles(offsets[phase])
            else:
                await self.wait_phase(c, phase, first_rd, t0)
            await self.regs.wr(D.REG_CTRL, 0x3)
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        watcher.cancel()
        self.model.run()
        what = f"{kind} in {phase}"
        self.sb.expect(state == D.RING_ST_HALTED, f"{what}: ring 0 state {state}")
        self.sb.expect(self.abort_rise is not None, f"{what}: abort_req never rose")
        if self.abort_rise is not None:
            self.check_no_write_after(self.abort_rise, what, dsts)
            open_reads = self.open_reads(c, first_rd, self.abort_rise)
            self.logger.info(f"{what}: abort_req at {self.abort_rise}, {open_reads} read "
                             "bursts of K, the low plane or V outstanding")
            if phase in self.OUTSTANDING_PHASES:
                self.sb.expect(open_reads > 0, f"{what}: no read burst outstanding at the "
                               "abort request")
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote its completion record")
        await self.check_fault_record(f"fault record after the {what}")
        await self.check_ring_regs()
        self.check_memory(f"memory after the {what}")
        await self.clear_faults()
        await self.restart_ring(0)
        self.model.run()

    async def run_phases(self, first_job):
        """The reference run, then for each phase a software abort and a
        deadline expiry, each followed by a normal job."""
        await self.load_table()
        offsets = await self.reference(first_job)
        if offsets is None:
            return
        job = first_job + 1
        for phase in self.PHASES:
            for deadline in (False, True):
                await self.aborted_job(job, phase, offsets, deadline)
                # The next job runs correctly.
                c = self.new_case()
                body, _ = self.job_body(job + 1, c)
                descs, rec = self.builder.job(job + 1, body)
                await self.submit(0, descs)
                if not await self.wait_done(job + 1, rec, f"the job after the {phase} abort"):
                    return
                job += 2
