"""SELECT of tokens and heads on random scores against the model and an
independent selection rule.

Each job clears the tables (random T and H, no warm-up), adds random
non-negative FP32 token and head scores, selects k tokens into one slot and
k' heads into another, selects again among the kept tokens into a third
slot, stores the image, and copies the slots and the image to memory.
k runs over 1, a random value, the candidate count, above it and 65535.
Checks: every slot against the rank rule computed here (stable sort by
score descending then index ascending), the second select only among the
first one's kept tokens, HEAD_MASK of each slot, the memory image (slots,
image with the not-pruned bits) against the model, every record OK.
"""

import numpy as np
import pyuvm

from env.nh_select_test import NhSelectTest, rank_select
from model import nh_desc as D
from model import nh_imp_model

CONFIGS = ("smallcell",)
SEED_SEL_RANDOM = 0x5E1A


@pyuvm.test()
class TestSelectRandom(NhSelectTest):
    """Random token and head selects, second select among kept tokens."""

    SEED = SEED_SEL_RANDOM
    CYCLE_LIMIT = 400_000

    async def one_job(self, job, k_tok, k_head):
        cfg, rng = self.cfg, self.rng
        t = int(rng.integers(2, cfg.max_tokens + 1))
        h = int(rng.integers(1, cfg.max_heads + 1))
        tok = rng.random(t).astype(np.float32)
        head = rng.random(h).astype(np.float32)
        k_tok = min(k_tok(t), 65535)
        k_head = min(k_head(h), 65535)
        k2 = max(1, int(rng.integers(1, max(2, k_tok))))
        body = [D.imp_clear(job, t, h, 0),
                self.f32_in(job, 0, tok, 0x000, fence=True),
                self.f32_in(job, 1, head, 0x800, fence=True),
                D.imp_add(job, 0x000, 0, t, fence=True),
                D.imp_add(job, 0x800, 0, h, src="heads"),
                D.select(job, 0, k_tok),
                D.select(job, 1, k_head, src="heads"),
                D.select(job, 2, k2),
                D.imp_store(job, self.img_addr)]
        outs = []
        for slot in range(3):
            desc, addr = self.slot_out(job, slot, slot, fence=True)
            body.append(desc)
            outs.append(addr)
        desc, img = self.image_out(job, 3, fence=True)
        body.append(desc)
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, f"job {job} halted its ring")
        # Independent expectation: the stored scores are fl(+0 + v) = v here.
        tok_bits = nh_imp_model.fp32_add(np.zeros(t, np.uint32), tok.view(np.uint32))
        head_bits = head.view(np.uint32)
        kept = rank_select(tok_bits, [True] * t, k_tok)
        kept_h = rank_select(head_bits, [True] * h, k_head)
        mask_h = sum(1 << i for i in kept_h)
        kept2 = rank_select(tok_bits, [i in kept for i in range(t)], k2)
        self.expect_slot(outs[0], kept, (1 << h) - 1, f"job {job} token slot (k={k_tok})")
        self.expect_slot(outs[1], kept_h, mask_h, f"job {job} head slot (k={k_head})")
        self.expect_slot(outs[2], kept2, mask_h, f"job {job} second token slot (k={k2})")
        self.logger.info(f"job {job}: T={t} H={h} k={k_tok} kept {len(kept)}, heads "
                         f"k={k_head} kept {len(kept_h)}, second select k={k2}")
        self.check_all(f"memory after job {job}")

    async def body(self):
        cases = [
            (lambda t: 1, lambda h: 1),
            (lambda t: int(self.rng.integers(1, t)), lambda h: max(1, h - 1)),
            (lambda t: t, lambda h: h),
            (lambda t: t + 5, lambda h: h + 3),
            (lambda t: 65535, lambda h: 65535),
            (lambda t: int(self.rng.integers(1, t)), lambda h: int(self.rng.integers(1, h + 1))),
        ]
        for n, (k_tok, k_head) in enumerate(cases):
            await self.one_job(0x30 + n, k_tok, k_head)
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
        spans = self.select_spans()
        self.logger.info(f"{len(spans)} SELECT-engine commands, cycles issue to completion: "
                         f"{[c - i for i, c, op, _ in spans if op == D.OP_SELECT]}")
