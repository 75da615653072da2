"""Base class of the macrocell tests of MANY with KV_STREAM beyond the
resident bound: one streamed command of 16 heads of dimension 32 over a
keep list of 400 of 440 tokens (the resident MANY work area of 400 kept
tokens, whose K and V regions count all 16 heads, is larger than the whole
scratchpad), KL_HEADS keeping two heads, causal queries of one block at
list positions from ``Q_POS0``, BF16 output, stressed memory. A test gives
``QUERIES`` and ``Q_POS0``.

O (every query row; the pruned heads' bytes keep their fill) is copied to
memory and the whole memory image is compared with the model bit for bit
(the (query, head) rows that differ are named in the log); the K and V
read bytes and bursts are compared with the attention sequencer page's
traffic formula. Prints one line "STREAM MACRO" with the command's cycles
(issue to completion on the engine ports) and read bytes."""

from env.nh_attn_many_test import NhAttnManyTest
from model import nh_attn_model as am
from model import nh_desc as D

TOKENS, KEPT, HEADS, DIM = 440, 400, 16, 32
HEAD_MASK = (1 << 3) | (1 << 12)


class NhAttnStreamMacroTest(NhAttnManyTest):
    """One streamed command beyond the resident bound (macrocell)."""

    CYCLE_LIMIT = 1_500_000
    ATTN_MANY = True
    QUERIES = 8
    Q_POS0 = 377

    def log_rows(self, c):
        """Name the (query, head) rows of the O copy that differ from the
        model's image (a diagnosis of a mismatch the memory comparison has
        already counted)."""
        lo, hi = self.out_ranges[0]
        got = self.mem.image()[lo:hi].reshape(c.nq, c.o_stride)
        want = self.model.mem_np[lo:hi].reshape(c.nq, c.o_stride)
        row = c.dim * 2
        bad = [(q, h) for q in range(c.nq) for h in range(c.h)
               if (got[q, h * row:(h + 1) * row] != want[q, h * row:(h + 1) * row]).any()]
        if bad:
            self.logger.error(f"O rows (query, head) that differ from the model: {bad}")

    async def body(self):
        await self.load_table()
        await self.log_desc()
        rng = self.rng
        tokens = sorted(int(i) for i in rng.choice(TOKENS, KEPT, replace=False))
        c = self.random_many_case(HEADS, DIM, TOKENS, self.QUERIES, tokens=tokens,
                                  head_mask=HEAD_MASK, causal=True, q_pos0=self.Q_POS0,
                                  out_fmt="bf16", kv_stream=True, q_zp=2, k_zp=-3, v_zp=1)
        self.place_many(c)
        resident = am.work_bytes(dict(c.fields(), kv_stream=False), self.model.cfg, KEPT)
        self.sb.expect(resident > self.cfg.spad_bytes, f"the resident work area ({resident} "
                       "bytes) fits the scratchpad: the test is not beyond the resident bound")
        job = 0x11
        body = self.many_descs(job, c, slot=0) + self.many_outputs_out(job, c)
        first_rd = len(self.mem.rd_log)
        self.engines.clear()
        what = f"the streamed command ({self.describe(c)})"
        ok = await self.run_attn_job(job, body, what)
        self.log_rows(c)
        got = self.check_reads(c, first_rd, what)
        spans = self.engines.spans(D.ENG_ATTN)
        self.sb.expect(ok and bool(spans), f"{what}: no ATTN completion on the engine ports")
        if spans:
            issue, done = spans[-1][0], spans[-1][1]
            print(f"STREAM MACRO: {KEPT} kept tokens, 2 of {HEADS} heads, D {DIM}, "
                  f"{self.QUERIES} queries at {self.Q_POS0}, causal: {done - issue} cycles, K "
                  f"{got['K'][0]} and V {got['V'][0]} read bytes")
