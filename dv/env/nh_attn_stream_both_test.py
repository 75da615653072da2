"""Base class of the test that runs the same MANY commands in both forms:
each random command that the resident MANY work area holds runs once
without KV_STREAM and once with it (the same operands, placement, O fill
and channels), each job compared with the model through the whole memory
image, and the two runs' O copies compared with each other byte for byte
(every query row, pruned heads' bytes included, which keep the common
fill). The streamed run's K and V read bytes are checked against the
page's traffic formula. A drawn command whose resident form does not fit
is drawn again."""

from env.nh_attn_stream_random import NhAttnStreamRandomTest


class NhAttnStreamBothTest(NhAttnStreamRandomTest):
    """Commands in the resident and the streamed form: identical results."""

    MAX_JOBS = 10
    # No NIBBLE or IMP_EN draws: both forms must run the command.
    EXT_NIBBLE = EXT_IMP = None

    def draw_tokens(self, n):
        return int(self.rng.integers(1, 49))

    def finish_case(self, n, c):
        # The streamed draw's Q_POS0 (causal merges), then KV_STREAM clear:
        # the case is placed with the resident form's work area
        # (``place_many`` raises ValueError when it does not fit), which is
        # larger than the streamed one, so both forms run the placement.
        c = super().finish_case(n, c)
        c.kv_stream = False
        return c

    def draw_both(self, n):
        c, _ = self.draw(n)
        return c

    async def run_form(self, job, c, stream, fill, k_chan, v_chan):
        c.kv_stream = stream
        body = self.many_descs(job, c, slot=job % 4, k_chan=k_chan, v_chan=v_chan, fill_o=fill)
        body += self.many_outputs_out(job, c)
        dst = self.out_ranges[0]
        what = f"job {job:#x}: {self.describe(c)}, K on {k_chan}, V on {v_chan}"
        self.logger.info(what)
        first_rd = len(self.mem.rd_log)
        t0 = self.cycle
        ok = await self.run_attn_job(job, body, what)
        if stream:
            self.check_reads(c, first_rd, what)
        return ok, dst, self.cycle - t0

    async def body(self):
        rng = self.rng
        await self.load_table()
        await self.log_desc()
        budget = self.CYCLE_BUDGET[self.cfg.name]
        spent = n = redraws = compared = 0
        while spent < budget and n < self.MAX_JOBS and redraws < 8 * self.MAX_JOBS:
            try:
                c = self.draw_both(n)
            except ValueError as err:
                self.logger.info(f"command {n}: drawn again ({err})")
                redraws += 1
                continue
            k_chan = int(rng.integers(0, 4))
            v_chan = (k_chan + int(rng.integers(1, 4))) % 4
            fill = self.fill_random(c.nq * c.o_stride)
            job = 0x20 + 2 * n
            ok0, dst0, cyc0 = await self.run_form(job, c, False, fill, k_chan, v_chan)
            ok1, dst1, cyc1 = await self.run_form(job + 1, c, True, fill, k_chan, v_chan)
            spent += cyc0 + cyc1
            if self.halted:
                break
            if ok0 and ok1:
                size = dst0[1] - dst0[0]
                same = self.mem.read_bytes(dst0[0], size) == self.mem.read_bytes(dst1[0], size)
                self.sb.expect(same, f"command {n}: the streamed form's O differs from the "
                               "resident form's")
                compared += 1
            self.logger.info(f"command {n}: resident job {cyc0} cycles, streamed {cyc1}")
            n += 1
        self.logger.info(f"{compared} commands compared in both forms in {spent} cycles")
        self.sb.expect(compared >= 4, f"only {compared} commands ran in both forms")
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
