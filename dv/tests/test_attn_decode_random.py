"""Single-query ATTN (decode) on random shapes against the model.

Each job runs one ATTN command over random H, D and T with INT8 keys and
values in memory: no keep list, a random keep list, every token listed, one
token; head masks with pruned heads; IMP_EN (with an IMP_CLEAR before and
the table image copied out after), INT8 and BF16 outputs, random zero
points, K and V channels. The memory agent adds random latency, stalls,
reordering and interleaving. O (with the bytes of pruned heads, which keep
their previous content) and the table image are copied to memory and the
whole memory image is compared with the model bit for bit. DESC faults log
only, so that every job runs whatever its status.
"""

import pyuvm

from env.nh_attn_test import NhAttnTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_ATTN_DECODE = 0xA77D
JOBS = 8


@pyuvm.test()
class TestAttnDecodeRandom(NhAttnTest):
    """Single-query attention: random shapes, keep lists, head masks."""

    SEED = SEED_ATTN_DECODE
    CLOCK_RATIO = None
    CYCLE_LIMIT = 600_000

    async def body(self):
        rng, cfg = self.rng, self.cfg
        await self.load_table()
        await self.log_desc()
        for n in range(JOBS):
            job = 0x20 + n
            h = int(rng.integers(1, cfg.max_heads + 1)) if n else cfg.max_heads
            dim = int(rng.choice([16, 32]))
            t = int(rng.integers(1, 49))
            tokens = self.tokens_of(n % 4, t)
            head_mask = int(rng.integers(0, 1 << h)) | 1 if n % 3 == 1 else None
            c = self.random_case(h, dim, t, tokens=tokens, head_mask=head_mask,
                                 imp=n % 2 == 0, out_fmt="bf16" if n % 4 == 3 else "int8",
                                 q_zp=int(rng.integers(-4, 5)), k_zp=int(rng.integers(-4, 5)),
                                 v_zp=int(rng.integers(-4, 5)), out_zp=int(rng.integers(-9, 9)))
            self.place(c)
            k_chan = int(rng.integers(0, 4))
            v_chan = (k_chan + int(rng.integers(1, 4))) % 4
            body = []
            if c.imp:
                body.append(D.imp_clear(job, t, h, 0))
            body += self.attn_descs(job, c, slot=n % 4, k_chan=k_chan, v_chan=v_chan)
            body += self.outputs_out(job, c)
            what = (f"job {job:#x}: H={h} D={dim} T={t} kept {c.kept_tokens} tokens, "
                    f"{c.kept_heads} heads, IMP_EN={int(c.imp)} {c.out_fmt} K on "
                    f"{k_chan}, V on {v_chan}")
            self.logger.info(what)
            await self.run_attn_job(job, body, what)
            if self.halted:
                break
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
