"""Refetch and other sub-command errors: a low-plane refetch (KL) that
completes with SLVERR, DECERR or TIMEOUT (first chunk, a later chunk, the
second flagged head) must raise NH_FLT_REFETCH with flt_info = K_LO +
h*D/2 and the ATTN's job, issue nothing more, wait for every issued
sub-command and complete with the DMA's status; errors of other
sub-commands (a K fetch, a QK^T, a pass-1 operation, a V fetch, a PV, the
flag operation) end the command the same way without an event of the
sequencer. After each failure a clean command must pass (no state left)."""

import pyuvm

from attn_base_test import AttnBaseTest
from model import nh_desc as D

SEED_ATTN_SEQ_REFETCH_ERR = 0xA803


@pyuvm.test()
class TestAttnSeqRefetchErr(AttnBaseTest):
    """Failing refetches and failing sub-commands."""

    SEED = SEED_ATTN_SEQ_REFETCH_ERR
    CYCLE_LIMIT = 300_000

    async def clean(self, n):
        rc = max(self.p.array_rows, 8)
        desc = self.attn_desc(h=2, d=16, t=2 * rc + 1, job=100 + n, nibble=True)
        await self.run_ok(desc, f"clean command after failure {n}",
                          param=self.random_param(True), flags=0b10)

    async def body(self):
        p = self.p
        rc = max(p.array_rows, 8)
        h = max(2, p.max_heads)
        nc = 3
        base = dict(h=h, d=16, t=nc * rc, nibble=True)
        refetch = [
            (("KL", 0, 0), D.ST_AXI_SLVERR, 0b01),
            (("KL", 1, 1), D.ST_AXI_DECERR, 0b11),
            (("KL", 1, 0), D.ST_AXI_TIMEOUT, 0b11),
        ]
        n = 0
        for key, status, flags in refetch:
            desc = self.attn_desc(job=70 + n, k_lo=0x05_0000_0040 + 0x100 * n, **base)
            await self.run_ok(desc, f"refetch {key} {D.STATUS_NAMES[status]}",
                              param=self.random_param(True), flags=flags,
                              errors={key: status})
            self.expect(("KL",) + key[1:] in self.bench.subs, f"{key} never issued")
            await self.clean(n)
            n += 1
        others = [
            (("K", 1), D.ST_AXI_SLVERR, True),
            (("A", 0), D.ST_DESC_ERR, False),
            (("P1", 1), D.ST_POISON, False),
            (("V", 0), D.ST_AXI_DECERR, False),
            (("PV", 1), D.ST_AXI_TIMEOUT, False),
            (("FLAG",), D.ST_POISON, True),
        ]
        for key, status, nibble in others:
            desc = self.attn_desc(job=80 + n, **dict(base, nibble=nibble))
            await self.run_ok(desc, f"failing {key} {D.STATUS_NAMES[status]}",
                              param=self.random_param(nibble), flags=0b1, errors={key: status})
            self.expect(key in self.bench.subs, f"{key} never issued")
            await self.clean(n)
            n += 1
