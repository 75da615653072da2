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
memory image). The runs are the module's parts (env.nh_parts): ``off``,
the causal-off run, and ``causal``, the two causal runs, each in a
simulation of its own after reset and the function-table load (same seed,
same operands); ``combine`` compares the causal runs' cycles with the
causal-off run's and prints one line "PREFILL TARGET ..." with the
figures. test_attn_prefill_util takes the MAC utilization from the same
part ``off`` (the runner runs it once for both modules).
"""

import pyuvm

from env import nh_parts
from env.nh_attn_prefill_test import Q_POS0_CAUSAL, NhAttnPrefillTest, figure_line

CONFIG = "macrocell"
TIMEOUT_S = 3600
CAUSAL_LIMIT = 0.60
PARTS = ("off", "causal")


def combine(figures):
    """The causal runs' cycles against the causal-off run's; prints the
    result line and returns the failures."""
    off, causal = figures["off"], figures["causal"]
    c0 = off["cycles"]
    line = figure_line(c0, off["macs"])
    failures = []
    for q0, cyc in ((Q_POS0_CAUSAL, causal["q64"]), (0, causal["q0"])):
        ratio = cyc / c0
        line += (f"; causal on, Q_POS0 {q0}: {cyc} cycles ({ratio:.3f} of causal off, "
                 f"limit {CAUSAL_LIMIT})")
        if not ratio <= CAUSAL_LIMIT:
            failures.append(f"causal run at Q_POS0 {q0}: {ratio:.3f} of the causal-off "
                            f"cycles, above {CAUSAL_LIMIT}")
    print(line)
    return failures


@pyuvm.test()
class TestAttnPrefillTarget(NhAttnPrefillTest):
    """MANY attention: O against the model, and the causal runs' cycles."""

    async def body(self):
        await self.load_table()
        await self.log_desc()
        cases = self.cases()
        figures = {}
        for part in nh_parts.selected(PARTS):
            figures[part] = await self.measure(part, cases)
        nh_parts.finish(self, figures, combine)
