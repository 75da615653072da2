"""Base class of the random MANY (prefill) ATTN tests: jobs of one MANY ATTN
command each, drawn until a cycle budget is spent, each compared with the
model through the whole memory image.

A job draws H, D and T, a query count around whole blocks of ARRAY_ROWS
(one row, a partial block, whole blocks, whole blocks and a partial one), a
Q_POS0 (with a keep list a list position with Q_POS0 + NQ at most COUNT;
without one a token position, now and then past T), the causal mask on or
off, no keep list, a random keep list, every token or one token, head masks
with pruned heads, INT8 or BF16 output and random zero points, K and V
channels. ``extensions`` adds NIBBLE and IMP_EN to a job (none here: the
built set); a NIBBLE job's threshold flags no (query, head) row, about half
of them or every row, in turn, and each threshold kind drawn must give its
flagged set in the model. A job with IMP_EN clears the tables before it and
copies their image out after it. DESC faults log only, so that every job
runs whatever its status."""

from env.nh_attn_many_test import NhAttnManyTest
from model import nh_attn_model as am
from model import nh_desc as D

THRESHOLDS = ("none", "some", "all")


class NhAttnManyRandomTest(NhAttnManyTest):
    """Random MANY jobs until ``CYCLE_BUDGET`` (core cycles per
    configuration) is spent or ``MAX_JOBS`` have run."""

    CYCLE_BUDGET = {}
    MAX_JOBS = 24
    CLOCK_RATIO = None
    CYCLE_LIMIT = 1_500_000

    def extensions(self, n):
        """NIBBLE and IMP_EN of the n-th job (both clear: the built set)."""
        return False, False

    def draw_tokens(self, n):
        """T of the n-th job."""
        macro = self.cfg.name == "macrocell"
        return int(self.rng.integers(1, (72 if macro else 40) + 1))

    def nq_limit(self, n):
        """The n-th job's largest query count."""
        return 40 if self.cfg.name == "macrocell" else 10

    def nq_kind(self, n):
        """The n-th job's kind of query count (0 one row, 1 a partial
        block, 2 a whole block, 3 whole blocks and a partial one), or None:
        drawn."""
        return None

    def finish_case(self, n, c):
        """The n-th job's case before its placement (KV_STREAM clear here)."""
        return c

    def expected_status(self, c):
        """The completion status the test expects of the case's ATTN."""
        return D.ST_OK

    def job_done(self, job, c, first_rd):
        """Checks of a finished job (read bursts from ``first_rd`` of the
        memory agent's read log on); none here."""

    def draw(self, n):
        """The n-th job's case and its threshold kind (None without NIBBLE);
        ValueError: it does not fit, drawn again."""
        rng, cfg = self.rng, self.cfg
        macro = cfg.name == "macrocell"
        h = int(rng.integers(1, (4 if macro else cfg.max_heads) + 1))
        dim = int(rng.choice([16, 32] if macro else [16, 16, 32]))
        t = self.draw_tokens(n)
        rows = cfg.array_rows
        # Query counts around whole blocks: one row, a partial block, whole
        # blocks, whole blocks and a partial one.
        options = [1, int(rng.integers(2, rows + 1)), rows, int(rng.integers(rows + 1, 3 * rows))]
        nq = int(rng.choice(options))
        if self.nq_kind(n) is not None:
            nq = options[self.nq_kind(n)]
        nq = min(nq, self.nq_limit(n))
        causal = bool(rng.random() < 0.5)
        tokens = self.tokens_of(n % 4, t)
        count = t if tokens is None else len(tokens)
        # With a keep list the queries are list positions Q_POS0 + q, at
        # most COUNT (a descriptor error otherwise); without one Q_POS0 is a
        # token position, now and then past T (every key visible).
        if tokens is not None:
            nq = min(nq, count)
            q_pos0 = int(rng.integers(0, count - nq + 1))
        else:
            q_pos0 = int(rng.integers(0, t + (t if n % 5 == 4 else 0)))
        head_mask = int(rng.integers(0, 1 << h)) | 1 if n % 3 == 1 else None
        nibble, imp = self.extensions(n)
        c = self.random_many_case(
            h, dim, t, nq, tokens=tokens, head_mask=head_mask, nibble=nibble, imp=imp,
            causal=causal, q_pos0=q_pos0, out_fmt="bf16" if n % 4 == 3 else "int8",
            q_zp=int(rng.integers(-4, 5)), k_zp=0 if nibble else int(rng.integers(-4, 5)),
            v_zp=int(rng.integers(-4, 5)), out_zp=int(rng.integers(-9, 9)))
        c = self.finish_case(n, c)
        kind = None
        if nibble and self.expected_status(c) == D.ST_OK:
            c.l_thr, kind = self.threshold_of(c, THRESHOLDS[len(self.kinds) % 3])
        return self.place_many(c), kind

    async def body(self):
        rng, cfg = self.rng, self.cfg
        await self.load_table()
        await self.log_desc()
        budget = self.CYCLE_BUDGET[cfg.name]
        spent = 0
        flagged = set()
        self.kinds = []
        n = redraws = 0
        while spent < budget and n < self.MAX_JOBS and redraws < 4 * self.MAX_JOBS:
            job = 0x20 + n
            try:
                c, kind = self.draw(n)
            except ValueError as err:
                self.logger.info(f"job {job:#x}: drawn again ({err})")
                redraws += 1
                continue
            k_chan = int(rng.integers(0, 4))
            v_chan = (k_chan + int(rng.integers(1, 4))) % 4
            body = [D.imp_clear(job, c.t, c.h, 0)] if c.imp else []
            body += self.many_descs(job, c, slot=n % 4, k_chan=k_chan, v_chan=v_chan)
            body += self.many_outputs_out(job, c)
            what = f"job {job:#x}: {self.describe(c)}, K on {k_chan}, V on {v_chan}"
            self.logger.info(what)
            t0 = self.cycle
            self.model.attn_last = None
            first_rd = len(self.mem.rd_log)
            await self.run_attn_job(job, body, what, expect=self.expected_status(c))
            spent += self.cycle - t0
            self.job_done(job, c, first_rd)
            res = self.attn_result()
            if kind is not None:
                self.kinds.append(kind)
            if res is not None and c.nibble:
                # A row without an unmasked kept key is never flagged (no
                # MANY row is such a row: position 0 is never masked).
                live = res.m_hi != am.NEG_INF
                got = int(res.flags[live].sum())
                flagged.add("none" if got == 0 else "all" if got == int(live.sum()) else "some")
            if self.halted:
                break
            n += 1
        self.logger.info(f"{n} MANY jobs in {spent} cycles; flagged row sets seen: {flagged}")
        # Each threshold kind drawn gave its flagged set (some: neither none
        # nor all rows of the command).
        self.sb.expect(flagged == set(self.kinds), f"flagged row sets {flagged}, thresholds "
                       f"drawn {sorted(set(self.kinds))}")
        self.sb.expect(n >= 4, f"only {n} MANY jobs ran within the cycle budget")
        # irq_fault rises exactly when the model raised a fault interrupt
        # (none in a run of legal commands; a drawn descriptor error's DESC
        # event raises it).
        want = bool(self.model.irq_status & self.model.IRQ_FAULT)
        rose = len(self.env.irq.rises("irq_fault")) > 0
        self.sb.expect(rose == want, f"irq_fault {'rose' if rose else 'never rose'}, the model "
                       f"{'raised' if want else 'raised no'} fault interrupt")
