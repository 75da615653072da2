"""MANY (prefill) ATTN with KV_STREAM in the macrocell beyond the resident
bound, against the model: 16 heads of dimension 32, a keep list of 400 of
440 tokens, KL_HEADS keeping two heads, 8 queries (a partial block) at
list positions 377 to 384 with the causal mask, BF16 output, stressed
memory.

The resident MANY work area of these 400 kept tokens (its K and V regions
count all 16 heads) is larger than the whole scratchpad, the streamed one
fits. The block reads the positions [0, 385) of each kept head in 13
chunks of 32, the last step of each pass merging chunks 11 and 12 (the
causal merge: chunk 12 starts after the block's first query). O (every query row, the
pruned heads' bytes keep their fill) is copied to memory and the whole
memory image is compared with the model bit for bit; the K and V read
bytes and bursts match the attention sequencer page's traffic formula.
Prints one line "STREAM MACRO" with the command's cycles (issue to
completion on the engine ports) and read bytes.
"""

import pyuvm

from env.nh_attn_many_test import NhAttnManyTest
from model import nh_attn_model as am
from model import nh_desc as D

CONFIG = "macrocell"
TIMEOUT_S = 1800
SEED_ATTN_MANY_STREAM_MACRO = 0x9F12
TOKENS, KEPT, HEADS, DIM, QUERIES, Q_POS0 = 440, 400, 16, 32, 8, 377
HEAD_MASK = (1 << 3) | (1 << 12)


@pyuvm.test()
class TestAttnManyStreamMacro(NhAttnManyTest):
    """MANY attention with KV_STREAM: 400 kept tokens, two kept heads,
    beyond the resident bound."""

    SEED = SEED_ATTN_MANY_STREAM_MACRO
    CYCLE_LIMIT = 1_500_000
    ATTN_MANY = True

    async def body(self):
        await self.load_table()
        await self.log_desc()
        rng = self.rng
        tokens = sorted(int(i) for i in rng.choice(TOKENS, KEPT, replace=False))
        c = self.random_many_case(HEADS, DIM, TOKENS, QUERIES, tokens=tokens,
                                  head_mask=HEAD_MASK, causal=True, q_pos0=Q_POS0,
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
        got = self.check_reads(c, first_rd, what)
        spans = self.engines.spans(D.ENG_ATTN)
        self.sb.expect(ok and bool(spans), f"{what}: no ATTN completion on the engine ports")
        if spans:
            issue, done = spans[-1][0], spans[-1][1]
            print(f"STREAM MACRO: {KEPT} kept tokens, 2 of {HEADS} heads, D {DIM}, "
                  f"{QUERIES} queries at {Q_POS0}, causal: {done - issue} cycles, K "
                  f"{got['K'][0]} and V {got['V'][0]} read bytes")
