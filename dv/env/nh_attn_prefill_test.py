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
"PREFILL TARGET" line; ``measure`` runs one part of the target's
measurements (env.nh_parts): ``off`` the causal-off run, ``causal`` the two
causal runs."""

import dataclasses

from env.nh_attn_many_test import NhAttnManyTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

SEED_PREFILL_TARGET = 0x9F11
QUERIES, TOKENS, HEADS, DIM = 64, 256, 4, 64
Q_POS0_CAUSAL = 64
MACS_PER_CYCLE = 512


def figure_line(cycles, macs):
    """The start of the "PREFILL TARGET" line of a causal-off run."""
    return (f"PREFILL TARGET: {QUERIES} queries, {TOKENS} tokens, {HEADS} heads, D {DIM}, "
            f"latency 100: causal off {cycles} cycles, {macs} MACs")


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
        return figure_line(cycles, macs)

    async def measure(self, part, cases):
        """The figures of one part, None when a run failed: ``off``, the
        causal-off run's cycles and MACs; ``causal``, the cycles of the
        causal runs at Q_POS0 64 and 0 (in that order)."""
        dense, causal, first = cases
        if part == "off":
            c0 = await self.run_causal_off(dense)
            if c0 is None:
                print("PREFILL TARGET: the causal-off run not measured (it failed)")
                return None
            return {"cycles": c0, "macs": self.macs(dense)}
        if part == "causal":
            c1 = await self.run_once(0x12, causal, f"the causal run at Q_POS0 {Q_POS0_CAUSAL}")
            c2 = await self.run_once(0x13, first, "the causal run at Q_POS0 0")
            if c1 is None or c2 is None:
                print("PREFILL TARGET: a causal run not measured (it failed)")
                return None
            return {"q64": c1, "q0": c2}
        raise ValueError(f"unknown part {part!r}")
