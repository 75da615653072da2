"""The prefill attention target (macrocell), its MAC utilization: one MANY
ATTN of 64 queries over 256 tokens, 4 heads of dimension 64, INT8 keys,
100-cycle memory latency, the causal mask off (the command and operands of
test_attn_prefill_target's causal-off run, from the same seed).

One ATTN job after a job that loads the function table; its cycles are the
ATTN command's issue to its completion on the engine ports. MAC
utilization = (MACs of QK^T and PV, 2 * 64 * 256 * 4 * 64) / (512 *
cycles), at least 50%. O is compared with the model (every byte, through
the memory image). Prints one line "PREFILL TARGET ..." with the figures.
"""

import pyuvm

from env.nh_attn_prefill_test import MACS_PER_CYCLE, NhAttnPrefillTest

CONFIG = "macrocell"
TIMEOUT_S = 3600
UTIL_LIMIT = 0.50


@pyuvm.test()
class TestAttnPrefillUtil(NhAttnPrefillTest):
    """MANY attention: MAC utilization with the causal mask off."""

    async def body(self):
        await self.load_table()
        await self.log_desc()
        dense, _, _ = self.cases()
        c0 = await self.run_causal_off(dense)
        if c0 is None:
            print("PREFILL TARGET: MAC utilization not measured (the causal-off run failed)")
            return
        macs = self.macs(dense)
        util = macs / (MACS_PER_CYCLE * c0)
        print(f"{self.figure_line(c0, macs)}, MAC utilization {util:.3f} (limit {UTIL_LIMIT})")
        self.sb.expect(util >= UTIL_LIMIT, f"MAC utilization {util:.3f}, below {UTIL_LIMIT}")
