"""Keep list and head mask: KL_TOKENS with a random ascending list (gather
with the window of each chunk), KL_HEADS with heads pruned (the pruned
form of the fetches, KL_HEADS on QK^T, GROUP_SKIP on PV, ROW_MASK on the
vector operations), both together, a HEAD_MASK that keeps every head
(dense form), IMP_EN with the keep list (ATT_KLIST and the list address),
and a slot with COUNT = 0 (the zero P rows and the single PV)."""

import pyuvm

from attn_base_test import AttnBaseTest

SEED_ATTN_SEQ_KEEP = 0xA7E1


@pyuvm.test()
class TestAttnSeqKeep(AttnBaseTest):
    """Keep lists and head masks."""

    SEED = SEED_ATTN_SEQ_KEEP
    CYCLE_LIMIT = 300_000

    async def body(self):
        p, rng = self.p, self.rng
        rc = max(p.array_rows, 8)
        h = p.max_heads
        t = min(p.max_tokens, 6 * rc)
        full = (1 << h) - 1
        cases = [
            ("tokens", dict(h=h, d=16, t=t, slot=0, kl_tokens=True), 3 * rc - 2, full),
            ("heads", dict(h=h, d=32, t=2 * rc + 3, slot=1, kl_heads=True), 0, full & ~0b10),
            ("tokens and heads, IMP_EN", dict(h=h, d=16, t=t, slot=1, kl_tokens=True,
                                             kl_heads=True, imp=True), 2 * rc + 1,
             full & ~0b1),
            ("heads all kept", dict(h=h, d=16, t=rc + 1, slot=0, kl_heads=True), 0, full),
            ("tokens, IMP_EN, BF16", dict(h=2, d=16, t=t, slot=0, kl_tokens=True, imp=True,
                                         out_fmt="bf16"), rc, 0b11),
        ]
        for n, (name, case, count, mask) in enumerate(cases):
            desc = self.attn_desc(job=30 + n, **case)
            idx = self.random_keep(case["t"], count) if case.get("kl_tokens") else None
            await self.run_ok(desc, name, param=self.random_param(False), indices=idx,
                              slot_mask=mask)
        # COUNT = 0: no chunk; the zero P rows of the kept heads and one PV.
        desc = self.attn_desc(h=h, d=16, t=t, job=40, slot=0, kl_tokens=True, kl_heads=True)
        await self.run_ok(desc, "empty keep list", indices=[], slot_mask=full & ~0b100)
