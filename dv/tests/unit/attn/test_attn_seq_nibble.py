"""Progressive precision (NIBBLE): flags none, some and all, with and
without a keep list, IMP_EN; the flagged heads' low-plane fetches (KL),
low-plane scores (LA), reruns (R1) and P2 of one head, the late V stream
(VL) and PV of the flagged heads (PVL), each against the model with its
order rules (refetch one head at a time in ascending order, one
low-score buffer, the K buffers free only after the last QK^T). Then
"other heads never wait for a refetch": the first low-plane fetch is held
by the DMA stub for thousands of cycles, and the unflagged heads' P2 and
every PV of the main stream must be issued meanwhile."""

import pyuvm

from attn_base_test import AttnBaseTest

SEED_ATTN_SEQ_NIBBLE = 0xA7F2
HOLD = 4000


@pyuvm.test()
class TestAttnSeqNibble(AttnBaseTest):
    """Flag patterns and the refetch queue beside the main stream."""

    SEED = SEED_ATTN_SEQ_NIBBLE
    CYCLE_LIMIT = 300_000

    async def body(self):
        p = self.p
        rc = max(p.array_rows, 8)
        h = p.max_heads
        full = (1 << h) - 1
        cases = [
            ("flags none", dict(h=h, d=16, t=3 * rc - 1), 0, None, full),
            ("flags some", dict(h=h, d=16, t=3 * rc - 1, imp=True), 0b101 & full, None, full),
            ("flags all", dict(h=h, d=32, t=2 * rc), full, None, full),
            ("flags some, keep list", dict(h=h, d=16, t=4 * rc, slot=0, kl_tokens=True,
                                          kl_heads=True), 0b1010 & full, 3 * rc - 3,
             full & ~0b1),
            ("one head flagged, one chunk", dict(h=1, d=64, t=rc - 2), 1, None, 1),
        ]
        for n, (name, case, flags, count, mask) in enumerate(cases):
            desc = self.attn_desc(job=50 + n, nibble=True, **case)
            idx = self.random_keep(case["t"], count) if count is not None else None
            await self.run_ok(desc, name, param=self.random_param(True), flags=flags,
                              indices=idx, slot_mask=mask)
        # A held refetch: head 0 flagged, heads 1.. not; KL(0, 0) takes HOLD
        # cycles. The main stream's P2 and PVs go on meanwhile.
        nc = 4
        desc = self.attn_desc(h=max(2, h), d=16, t=nc * rc, job=60, nibble=True)
        plan, start, end, status = await self.run_ok(
            desc, "held refetch", param=self.random_param(True), flags=0b1,
            latency={("KL", 0, 0): HOLD})
        subs = self.bench.subs
        kl = subs.get(("KL", 0, 0))
        if self.expect(kl is not None and kl["cpl"] is not None, "held refetch: KL(0, 0) "
                       "missing"):
            for key in [("P2U",)] + [("PV", c) for c in range(nc)]:
                rec = subs.get(key)
                self.expect(rec is not None and rec["issue"] < kl["cpl"],
                            f"held refetch: {key} issued at {rec and rec['issue']}, not before "
                            f"the held KL(0, 0) completed at {kl['cpl']}")
