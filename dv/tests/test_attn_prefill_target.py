"""The prefill attention target (macrocell), its causal part: one MANY ATTN
of 64 queries over 256 tokens, 4 heads of dimension 64, INT8 keys,
100-cycle memory latency, run with the causal mask off and on.

Runs (each one ATTN job after a job that loads the function table; the
cycles are the ATTN command's issue to its completion on the engine ports):

* causal off: the reference of the two causal runs;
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

O of the three runs is compared with the model (every byte, through the
memory image). The MAC utilization of the causal-off run is
test_attn_prefill_util's (the same command from the same seed). Prints one
line "PREFILL TARGET ..." with the figures.
"""

import pyuvm

from env.nh_attn_prefill_test import Q_POS0_CAUSAL, NhAttnPrefillTest

CONFIG = "macrocell"
TIMEOUT_S = 3600
CAUSAL_LIMIT = 0.60


@pyuvm.test()
class TestAttnPrefillTarget(NhAttnPrefillTest):
    """MANY attention: O against the model, and the causal runs' cycles."""

    async def body(self):
        await self.load_table()
        await self.log_desc()
        dense, causal, first = self.cases()
        c0 = await self.run_causal_off(dense)
        c1 = await self.run_once(0x12, causal, f"the causal run at Q_POS0 {Q_POS0_CAUSAL}")
        c2 = await self.run_once(0x13, first, "the causal run at Q_POS0 0")
        if c0 is None:
            print("PREFILL TARGET: causal runs not compared (the causal-off run failed)")
            return
        line = self.figure_line(c0, self.macs(dense))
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
