"""Base class of the prefill attention target tests (macrocell): one MANY
ATTN of 64 queries over 256 tokens, 4 heads of dimension 64, INT8 keys,
100-cycle memory latency, the same operands in every test (drawn from one
seed).

Each run is one ATTN job after a job that loads the function table; its
cycles are the ATTN command's issue to its completion on the engine ports,
and its O (every byte, through the memory image) is compared with the
model. The runs: causal off; causal on at Q_POS0 = 64 (the second 64-query
command of a 256-token prompt whose K and V are all projected: queries at
positions 64 to 127); causal on at Q_POS0 = 0 (the command the attention
sequencer page names for its target). ``figure_line`` gives the text of a
"PREFILL TARGET" line."""

import dataclasses

from env.nh_attn_many_test import NhAttnManyTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

SEED_PREFILL_TARGET = 0x9F11
QUERIES, TOKENS, HEADS, DIM = 64, 256, 4, 64
Q_POS0_CAUSAL = 64
MACS_PER_CYCLE = 512


class NhAttnPrefillTest(NhAttnManyTest):
    """The prefill target's command and its cycle measurement."""

    SEED = SEED_PREFILL_TARGET
    CYCLE_LIMIT = 2_000_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet(rd_lat=(100, 100), wr_lat=(10, 10))

    def cases(self):
        """The causal-off command and its causal forms at Q_POS0 64 and 0
        (one draw of the operands)."""
        dense = self.place_many(self.random_many_case(HEADS, DIM, TOKENS, QUERIES))
        causal = dataclasses.replace(dense, causal=True, q_pos0=Q_POS0_CAUSAL)
        first = dataclasses.replace(dense, causal=True, q_pos0=0)
        return dense, causal, first

    async def run_once(self, job, c, what):
        """Cycles of one ATTN job from the command's issue to its
        completion, or None."""
        body = self.many_descs(job, c, slot=0) + self.many_outputs_out(job, c)
        self.engines.clear()
        ok = await self.run_attn_job(job, body, what)
        spans = self.engines.spans(D.ENG_ATTN)
        if not ok or not spans:
            self.sb.expect(bool(spans), f"{what}: no ATTN completion on the engine ports")
            return None
        issue, done, _, _ = spans[-1]
        return done - issue

    async def run_causal_off(self, dense):
        return await self.run_once(0x11, dense, "the causal-off run")

    def figure_line(self, cycles, macs):
        return (f"PREFILL TARGET: {QUERIES} queries, {TOKENS} tokens, {HEADS} heads, D {DIM}, "
                f"latency 100: causal off {cycles} cycles, {macs} MACs")
