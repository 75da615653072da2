"""Dense commands (no keep list): one chunk, several chunks with a short
last chunk, INT8 and BF16 output, IMP_EN, the DMA channels of K and V
spread over the four channels. Every sub-command against the expansion
model with exact fields, every order rule, the double buffers, the column
records, the ownership and the completion; and the overlap the page
promises: with a slow array, the fetch of chunk c+1 is offered before A(c)
completes."""

import pyuvm

from attn_base_test import AttnBaseTest

SEED_ATTN_SEQ_DENSE = 0xA7D0


@pyuvm.test()
class TestAttnSeqDense(AttnBaseTest):
    """Dense single-query commands and the K fetch overlap."""

    SEED = SEED_ATTN_SEQ_DENSE
    CYCLE_LIMIT = 200_000

    async def body(self):
        p = self.p
        rc = max(p.array_rows, 8)
        h = p.max_heads
        cases = [
            dict(h=1, d=16, t=3),
            dict(h=h, d=16, t=rc),
            dict(h=2, d=32, t=3 * rc + 1, out_fmt="bf16"),
            dict(h=h, d=16, t=5 * rc - 3, imp=True, k_chan=2, v_chan=3),
            dict(h=1, d=128, t=2 * rc, k_chan=3, v_chan=0, out_signed=False),
        ]
        for n, case in enumerate(cases):
            desc = self.attn_desc(job=10 + n, **case)
            await self.run_ok(desc, f"dense {case}", param=self.random_param(False))
        # Overlap: a slow array that runs one command at a time and a fast
        # DMA; K(c+1) must be offered before A(c) completes.
        for stub in self.bench.stubs:
            stub.ready_prob = 1.0
        self.bench.stubs[4].serial = True
        nc = 6
        lat = {("A", c): 60 for c in range(nc)}
        desc = self.attn_desc(h=2, d=16, t=nc * rc, job=20)
        plan, start, end, status = await self.run_ok(desc, "overlap", latency=lat)
        subs = self.bench.subs
        for c in range(nc - 1):
            k_next, a_c = subs.get(("K", c + 1)), subs.get(("A", c))
            if self.expect(k_next and a_c and a_c["cpl"], f"overlap: K({c + 1}) or A({c}) "
                           "missing"):
                self.expect(k_next["offer"] < a_c["cpl"],
                            f"overlap: K({c + 1}) offered at {k_next['offer']}, after A({c}) "
                            f"completed at {a_c['cpl']}")
