"""The prefill attention target (macrocell): one MANY ATTN of 64 queries over
256 tokens, 4 heads of dimension 64, INT8 keys, 100-cycle memory latency.

Runs (each one ATTN job after a job that loads the function table; the
cycles are the ATTN command's issue to its completion on the engine ports):

* causal off: MAC utilization = (MACs of QK^T and PV, 2 * 64 * 256 * 4 * 64)
  / (512 * cycles) at least 50%;
* causal on, the same operands, Q_POS0 = 64: at most 60% of the causal-off
  run's cycles;
* causal on, Q_POS0 = 0 (the command the attention sequencer page names for
  its target): at most 60% of the causal-off run's cycles.

Q_POS0 = 64 makes the causal run the second 64-query command of a
256-token prompt whose K and V are all projected (queries at positions 64
to 127). Query q sees keys 0 to 64 + q; with blocks of 32 queries and key
chunks of 16 (ARRAY_ROWS and ARRAY_COLS of the macrocell), the first block
(positions 64 to 95) needs key chunks 0 to 5 and the second (96 to 127)
chunks 0 to 7, of 16 each: 14 of the 32 block-chunks of the causal-off run
(44%): the chunks that cross the diagonal are computed and masked, those
wholly after the block's last query are skipped. It is a
real command from the middle of a prompt: Q_POS0 = 0 (the first command)
would skip all but the diagonal chunks and Q_POS0 = 192 (the last) nothing
(the causal-off run's work); a middle command measures the skip and the
masked diagonal together.

O of both runs is compared with the model (every byte, through the memory
image). Prints one line "PREFILL TARGET ..." with the figures.
"""

import dataclasses

import pyuvm

from env.nh_attn_many_test import NhAttnManyTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIG = "macrocell"
TIMEOUT_S = 3600
SEED_PREFILL_TARGET = 0x9F11
QUERIES, TOKENS, HEADS, DIM = 64, 256, 4, 64
Q_POS0_CAUSAL = 64
MACS_PER_CYCLE = 512
UTIL_LIMIT = 0.50
CAUSAL_LIMIT = 0.60


@pyuvm.test()
class TestAttnPrefillTarget(NhAttnManyTest):
    """MANY attention: MAC utilization, and the causal run's cycles."""

    SEED = SEED_PREFILL_TARGET
    CYCLE_LIMIT = 2_000_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet(rd_lat=(100, 100), wr_lat=(10, 10))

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

    async def body(self):
        await self.load_table()
        await self.log_desc()
        dense = self.place_many(self.random_many_case(HEADS, DIM, TOKENS, QUERIES))
        causal = dataclasses.replace(dense, causal=True, q_pos0=Q_POS0_CAUSAL)
        first = dataclasses.replace(dense, causal=True, q_pos0=0)
        macs = self.macs(dense)
        c0 = await self.run_once(0x11, dense, "the causal-off run")
        c1 = await self.run_once(0x12, causal, f"the causal run at Q_POS0 {Q_POS0_CAUSAL}")
        c2 = await self.run_once(0x13, first, "the causal run at Q_POS0 0")
        if c0 is None:
            print("PREFILL TARGET: not measured (the causal-off run failed)")
            return
        util = macs / (MACS_PER_CYCLE * c0)
        line = (f"PREFILL TARGET: {QUERIES} queries, {TOKENS} tokens, {HEADS} heads, D {DIM}, "
                f"latency 100: causal off {c0} cycles, {macs} MACs, MAC utilization {util:.3f} "
                f"(limit {UTIL_LIMIT})")
        self.sb.expect(util >= UTIL_LIMIT, f"MAC utilization {util:.3f}, below {UTIL_LIMIT}")
        for q0, cyc in ((Q_POS0_CAUSAL, c1), (0, c2)):
            if cyc is None:
                line += f"; causal on, Q_POS0 {q0}: not measured (the run failed)"
                continue
            ratio = cyc / c0
            line += (f"; causal on, Q_POS0 {q0}: {cyc} cycles ({ratio:.3f} of causal off, "
                     f"limit {CAUSAL_LIMIT})")
            self.sb.expect(ratio <= CAUSAL_LIMIT, f"causal run at Q_POS0 {q0}: {ratio:.3f} of "
                           f"the causal-off cycles, above {CAUSAL_LIMIT}")
        print(line)
