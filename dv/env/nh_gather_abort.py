"""Base class of the tests that abort a job while gathered reads are
outstanding (software abort, deadline expiry)."""

import cocotb
from cocotb.triggers import FallingEdge

from env.nh_mem_config import NhMemConfig
from env.nh_select_test import NhSelectTest
from env.nh_spad_write_monitor import NhSpadWriteMonitor
from model import nh_desc as D

ROWS = 200
ROW = 24
MEM_RS = 56


class NhGatherAbortTest(NhSelectTest):
    """A job of long gathers and a scatter aborted by ``trigger`` (software
    abort here; a subclass may wait for a deadline expiry instead)."""

    CYCLE_LIMIT = 300_000
    ABORT_SRC = D.FLT_SW_ABORT

    def mem_config(self):
        return NhMemConfig(rd_lat=(40, 100), wr_lat=(20, 60), r_stall=0.1, w_stall=0.5,
                           stall_len=12)

    async def watch_abort(self):
        edge = FallingEdge(self.dut.clk)
        while self.abort_rise is None:
            await edge
            if int(self.dut.u_top.abort_req.value):
                self.abort_rise = self.env.clocks.cycle - 1

    def gather_job(self, job, deadline=0):
        """Keep list in slot 0, three gathers and a scatter; returns
        (descriptors, record, destination ranges)."""
        rng = self.rng
        indices = sorted(int(i) for i in rng.choice(ROWS, 3 * ROWS // 4, replace=False))
        src = self.builder.put(self.fill_random(ROWS * MEM_RS))
        dst = self.builder.put(self.fill_random(ROWS * MEM_RS))
        kl = dict(kl=0, kl_tokens=True)
        n = len(indices)
        body = [self.bytes_in(job, 0, D.keep_slot(indices, 1), self.slot_addr(0)),
                self.bytes_in(job, 1, self.fill_random(n * ROW), 0x2000), D.fence(job)]
        for c in range(3):
            body.append(D.dma(job, c, "rd", src, 0x100 + c * 0x200, ROW,
                              rows=ROWS, mem_rs=MEM_RS, spad_rs=0, max_len=0, gather=True,
                              **kl))
        body.append(D.dma(job, 3, "wr", dst, 0x2000, ROW, rows=ROWS, mem_rs=MEM_RS,
                          spad_rs=ROW, max_len=0, scatter=True, **kl))
        descs, rec = self.builder.job(job, body, deadline=deadline)
        return descs, rec, [(dst, dst + ROWS * MEM_RS), (rec, rec + D.REC_BYTES)]

    async def trigger(self, job):
        """Software abort once read bursts are open and W beats are owed."""
        def w_owed():
            return any(len(b["w"]) < b["beats"] for b in self.mem.wr_log)

        for _ in range(20000):
            if self.mem.outstanding() > 2 and w_owed():
                break
            await self.cycles(2)
        self.sb.expect(w_owed(), "no W beats owed at the abort point")
        await self.regs.wr(D.REG_CTRL, 0x3)
        return self.cycle

    async def body(self):
        # The job's scratchpad writers are the DMA (and no vector or select
        # command runs); both clients are watched.
        spad_mon = NhSpadWriteMonitor(self.dut, self.env.clocks, ("dma", "vec")).start()
        self.abort_rise = None
        watcher = cocotb.start_soon(self.watch_abort())
        job = 0xE1
        descs, rec, dsts = self.gather_job(job, deadline=self.deadline())
        self.model.abort_job(job, src=self.ABORT_SRC)
        self.env.irq.clear()
        await self.submit(0, descs)
        abort_cycle = await self.trigger(job)
        cons, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the abort")
        await self.wait_status_idle()
        idle = self.cycle
        await self.wait_quiet()
        watcher.cancel()
        self.model.run()
        self.sb.expect(self.abort_rise is not None, "abort_req never rose")
        rise = self.abort_rise if self.abort_rise is not None else abort_cycle
        open_reads = [b for b in self.mem.rd_log
                      if b["ar_cycle"] <= rise and (b["last_r"] is None or b["last_r"] > rise)]
        self.logger.info(f"abort at {abort_cycle}, abort_req at {rise}: {len(open_reads)} read "
                         "bursts outstanding")
        self.sb.expect(len(open_reads) > 0, "no read burst was outstanding at the abort")
        self.check_no_write_after(rise, "abort with gathers outstanding", dsts)
        late = spad_mon.after(rise + self.ABORT_GRACE, idle)
        self.sb.expect(not any(late.values()), "scratchpad writes after the abort: "
                       + ", ".join(f"{c} {len(v)} (first {v[:1]})" for c, v in late.items() if v))
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       "the aborted job wrote its completion record")
        self.sb.expect(self.mem.outstanding() == 0, "bursts left without a response")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, "irq_fault not raised")
        await self.check_fault_record("fault record after the abort")
        await self.check_ring_regs()
        self.check_memory("memory after the abort")

        await self.clear_faults()
        await self.restart_ring(0)
        job = 0xE2
        descs, rec2, _ = self.gather_job(job)
        out, _ = self.spad_out(job, 1, 0x100, ROW, fence=True)
        descs = descs[:-1] + [out] + descs[-1:]
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec2, job, D.ST_OK)
        self.check_memory("memory after the restart")
        await self.check_ring_regs()
        spad_mon.stop()

    def deadline(self):
        return 0
