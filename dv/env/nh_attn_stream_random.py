"""Base class of the random tests of MANY with KV_STREAM (streamed keys and
values, attention sequencer page, "Streamed keys and values (KV_STREAM)"):
the jobs of the random MANY tests with KV_STREAM set and T drawn up to
MAX_TOKENS, so that most commands keep more tokens than the resident MANY
work area holds, each compared with the model through the whole memory
image, and the AXI read bytes and bursts of its K and V against the page's
traffic formula.

Every fourth job (from the first) has T = MAX_TOKENS; the others draw T
up to MAX_TOKENS or, now and then, a small T that the resident form also
takes. The query counts cycle through several blocks, a partial block,
a whole block and one row, and every other causal job puts Q_POS0 one
below a chunk boundary, so that blocks end in a chunk that starts after
their first query (the page's causal merge of the last two chunks); the
legal jobs must together exercise the merge, partial blocks, several
blocks with growing n_b, CAUSAL on and off, keep lists, pruned heads and
both output formats. NIBBLE and IMP_EN, not built in the streamed form,
are drawn on a few jobs: those must complete with DESC_ERR and read no K
or V. The page's
traffic: for each pair (block b, kept head h) the D-byte rows of head h of
the positions [0, n_b) of K twice and of V once, each row carried by the
bursts of the burst split rule (``NhAxiReadCounter.expect_rows``)."""

from env.nh_attn_many_random import NhAttnManyRandomTest
from model import nh_attn_model as am
from model import nh_desc as D


class NhAttnStreamRandomTest(NhAttnManyRandomTest):
    """Random MANY jobs with KV_STREAM until ``CYCLE_BUDGET`` is spent."""

    ATTN_MANY = True
    # Jobs n with n % 8 == EXT_NIBBLE draw NIBBLE, n % 8 == EXT_IMP IMP_EN
    # (descriptor errors of the streamed form).
    EXT_NIBBLE = 5
    EXT_IMP = 6
    # The least number of jobs whose kept tokens the resident MANY work area
    # cannot hold (at the test's WORK, below the scratchpad's data top).
    MIN_BEYOND = 2

    def extensions(self, n):
        return n % 8 == self.EXT_NIBBLE, n % 8 == self.EXT_IMP

    def draw_tokens(self, n):
        cfg = self.cfg
        if n % 4 == 0:
            return cfg.max_tokens
        if n % 4 == 2 and self.rng.random() < 0.5:
            return int(self.rng.integers(1, 41))
        return int(self.rng.integers(41, cfg.max_tokens + 1))

    # Query-count kinds in turn (``nq_kind``): mostly several blocks, so
    # that n_b grows from block to block under CAUSAL.
    NQ_KINDS = (3, 1, 3, 2, 0, 3, 1, 3)

    def nq_kind(self, n):
        return self.NQ_KINDS[n % len(self.NQ_KINDS)]

    def finish_case(self, n, c):
        c.kv_stream = True
        rc = am.fetch_rows(self.model.cfg)
        if c.causal and n % 2 == 1:
            # Q_POS0 one below a chunk boundary: a block of two or more
            # queries there ends in the next chunk, whose start is after the
            # block's first query, so its passes merge the last two chunks.
            q_pos0 = c.q_pos0 // rc * rc + rc - 1
            if c.tokens is None or q_pos0 + c.nq <= len(c.tokens):
                c.q_pos0 = q_pos0
        return c

    def features(self, c):
        """The streamed-form features a legal job exercises."""
        rc = am.fetch_rows(self.model.cfg)
        blocks = am.many_blocks(c.nq, c.kept_tokens, c.q_pos0, c.causal, self.cfg.array_rows)
        out = set()
        for q0, qbb, nb in blocks:
            n_chunks = -(-nb // rc)
            if c.causal and n_chunks >= 2 and (n_chunks - 1) * rc > c.q_pos0 + q0:
                out.add("causal merge")
            if qbb < self.cfg.array_rows:
                out.add("partial block")
        if len(blocks) > 1:
            out.add("several blocks")
            if len({nb for _, _, nb in blocks}) > 1:
                out.add("n_b growing")
        out.add("causal" if c.causal else "no causal")
        if c.tokens is not None:
            out.add("keep list")
        if c.kept_heads < c.h:
            out.add("pruned head")
        out.add(c.out_fmt)
        return out

    def expected_status(self, c):
        return D.ST_DESC_ERR if c.nibble or c.imp else D.ST_OK

    def job_done(self, job, c, first_rd):
        got = self.check_reads(c, first_rd, f"job {job:#x}",
                               ok=self.expected_status(c) == D.ST_OK)
        beyond = not self.resident_fits(c)
        self.beyond += int(beyond and self.expected_status(c) == D.ST_OK)
        if self.expected_status(c) == D.ST_OK:
            self.seen |= self.features(c)
        self.most_kept = max(self.most_kept, c.kept_tokens if not (c.nibble or c.imp) else 0)
        self.logger.info(f"job {job:#x}: K {got['K']}, V {got['V']} (bytes, bursts); resident "
                         f"form {'refused' if beyond else 'fits'}")

    async def body(self):
        self.beyond = 0
        self.most_kept = 0
        self.seen = set()
        await super().body()
        want = {"causal merge", "partial block", "several blocks", "n_b growing", "causal",
                "no causal", "keep list", "pruned head", "int8", "bf16"}
        self.logger.info(f"features of the legal jobs: {sorted(self.seen)}")
        self.sb.expect(want <= self.seen, f"features no legal job exercised: "
                       f"{sorted(want - self.seen)}")
        self.logger.info(f"{self.beyond} streamed jobs beyond the resident bound, at most "
                         f"{self.most_kept} kept tokens")
        self.sb.expect(self.beyond >= self.MIN_BEYOND, f"only {self.beyond} jobs kept more "
                       "tokens than the resident form holds")
        self.sb.expect(self.most_kept == self.cfg.max_tokens,
                       f"no job kept MAX_TOKENS tokens (at most {self.most_kept})")
