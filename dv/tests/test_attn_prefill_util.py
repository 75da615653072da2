"""The prefill attention target (macrocell), its MAC utilization: one MANY
ATTN of 64 queries over 256 tokens, 4 heads of dimension 64, INT8 keys,
100-cycle memory latency, the causal mask off (the command and operands of
test_attn_prefill_target's causal-off run, from the same seed).

One ATTN job after a job that loads the function table; its cycles are the
ATTN command's issue to its completion on the engine ports. MAC
utilization = (MACs of QK^T and PV, 2 * 64 * 256 * 4 * 64) / (512 *
cycles), at least 50%. O is compared with the model (every byte, through
the memory image). Prints one line "PREFILL TARGET ..." with the figures.

The run is the part ``off`` of test_attn_prefill_target (PARTS_OF; the
same command, operands and checks), which the runner runs once for both
modules: this module passes when that part passes and ``combine`` finds
the utilization at the limit or above. Run without the runner, the module
runs the part itself.
"""

import pyuvm

from env import nh_parts
from env.nh_attn_prefill_test import MACS_PER_CYCLE, NhAttnPrefillTest, figure_line

CONFIG = "macrocell"
TIMEOUT_S = 3600
UTIL_LIMIT = 0.50
PARTS_OF = "test_attn_prefill_target"
PARTS = ("off",)


def combine(figures):
    """The MAC utilization of the causal-off run; prints the result line and
    returns the failures."""
    off = figures["off"]
    c0, macs = off["cycles"], off["macs"]
    util = macs / (MACS_PER_CYCLE * c0)
    print(f"{figure_line(c0, macs)}, MAC utilization {util:.3f} (limit {UTIL_LIMIT})")
    if not util >= UTIL_LIMIT:
        return [f"MAC utilization {util:.3f}, below {UTIL_LIMIT}"]
    return []


@pyuvm.test()
class TestAttnPrefillUtil(NhAttnPrefillTest):
    """MANY attention: MAC utilization with the causal mask off."""

    async def body(self):
        await self.load_table()
        await self.log_desc()
        cases = self.cases()
        figures = {}
        for part in nh_parts.selected(PARTS):
            figures[part] = await self.measure(part, cases)
        nh_parts.finish(self, figures, combine)
