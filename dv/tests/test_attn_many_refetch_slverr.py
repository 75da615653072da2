"""A low-plane refetch that returns SLVERR in a MANY (prefill) ATTN (a corner
case of the requirements), against the model.

A MANY NIBBLE ATTN (a query block and a partial one, a keep list) whose
threshold flags every (query, head) row reads the low plane of every kept
head; one low-plane row (one kept token of one head) answers SLVERR. The
command fails: the DMA's fault event carries the failing burst's address
and the attention sequencer raises REFETCH; at the default severities the
job aborts. Checks: ring 0 halted with its consumer index as the model
gives it; FLT_STATUS holds DMA_RD and REFETCH; the first-error capture is
one of the two with the job's id (DMA_RD: with the burst's AxADDR); the
model's last two events DMA_RD then REFETCH; no completion record; no write
after the failing burst; STATUS idle; then, after the error is removed,
RING_CTRL.restart and the same command again, its outputs and table image
match the model and every row is flagged.
"""

import pyuvm

from env.nh_attn_many_test import NhAttnManyTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_ATTN_MANY_REFETCH = 0x5E3A
TOKENS = 20
KEPT = [0, 2, 3, 5, 8, 9, 13, 17, 19]
BAD_TOKEN = 8  # entry 4 of the list
BAD_HEAD = 2


@pyuvm.test()
class TestAttnManyRefetchSlverr(NhAttnManyTest):
    """SLVERR on a MANY low-plane refetch: fault record, idle, restart."""

    SEED = SEED_ATTN_MANY_REFETCH
    CYCLE_LIMIT = 900_000
    # MANY with NIBBLE and IMP_EN: the model runs it as the attention
    # sequencer page specifies it.
    ATTN_MANY = True

    def make_case(self):
        cfg = self.cfg
        c = self.random_many_case(cfg.max_heads, 16, TOKENS, cfg.array_rows + 2, nibble=True,
                                  imp=True, tokens=list(KEPT))
        c.l_thr = self.threshold(c, "all")
        return self.place_many(c)

    def job_body(self, job, c):
        body = [D.imp_clear(job, c.t, c.h, 0)]
        body += self.many_descs(job, c, slot=0)
        return body + self.many_outputs_out(job, c)

    async def body(self):
        await self.load_table()
        c = self.make_case()
        bad = c.klo_mem + BAD_TOKEN * c.k_ts + BAD_HEAD * (c.dim // 2)
        self.inject_axi_error(bad, bad + c.dim // 2, "slverr", "read")
        job = 0x41
        descs, rec = self.builder.job(job, self.job_body(job, c))
        dsts = [(rec, rec + D.REC_BYTES)] + list(self.out_ranges)
        self.env.irq.clear()
        await self.submit(0, descs)
        _, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state}, the refetch error "
                       "aborts the job")
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        got = await self.fault_record()
        beat = self.cfg.beat_bytes
        want = 1 << D.FLT_DMA_RD | 1 << D.FLT_REFETCH
        self.sb.expect(got["status"] & want == want, f"FLT_STATUS {got['status']:#x} lacks DMA_RD "
                       "or REFETCH")
        self.sb.expect(got["valid"] == 1 and got["job"] == job
                       and got["src"] in (D.FLT_DMA_RD, D.FLT_REFETCH),
                       f"first-error capture {got}: DMA_RD or REFETCH of job {job:#x}")
        if got["src"] == D.FLT_DMA_RD:
            self.sb.expect(got["info"] == bad - bad % beat, f"DMA_RD info {got['info']:#x}, "
                           f"the failing burst starts at {bad - bad % beat:#x}")
        fm = self.model.faults
        self.sb.expect([e.src for e in fm.events][-2:] == [D.FLT_DMA_RD, D.FLT_REFETCH],
                       f"model events {fm.events}")
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       "the aborted job wrote its completion record")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, "irq_fault not raised")
        dma_fault = [b for b in self.mem.rd_log if b["kind"] == "slverr"]
        self.sb.expect(len(dma_fault) >= 1, "no low-plane burst answered SLVERR")
        if dma_fault:
            self.check_no_write_after(dma_fault[0]["last_r"] + 200, "after the refetch error",
                                      dsts)
        await self.check_ring_regs()
        self.check_memory("memory after the refetch error")

        # The error removed, the ring restarted, the same command again.
        self.mem_cfg.errors.clear()
        self.model.clear_axi_errors()
        await self.clear_faults()
        await self.restart_ring(0)
        self.model.run()
        job = 0x42
        ok = await self.run_attn_job(job, self.job_body(job, c), "the job after the restart")
        res = self.attn_result()
        self.sb.expect(ok and res is not None and bool(res.flags.all()),
                       "the restarted command flags every row")
