"""A layer sequence in one job: the ATTN importance streams accumulate over
the layers, then SELECT keeps the top tokens and heads and the next layer
runs on them, against the model.

One job: IMP_CLEAR (T tokens, H heads, warm-up of two layers); two dense
ATTN layers with IMP_EN (their own Q, K and V); a head SELECT into slot 1
and a token SELECT into slot 0 (the slot's HEAD_MASK is then the new head
bits); a third ATTN layer with IMP_EN that takes slot 0's tokens and head
mask; a fourth, warm-up-free layer on the same slot with NIBBLE. Every
layer's O is copied out after it; at the end the table image and both
slots are copied out. The memory image (outputs, slots, table scores, the
layer count) is compared with the model. A second job repeats the sequence
with a warm-up of three layers, so that its SELECT keeps every candidate.
"""

import pyuvm

from env.nh_attn_test import NhAttnTest, f32_bits
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_ATTN_LAYERS = 0x1A7E


@pyuvm.test()
class TestAttnLayers(NhAttnTest):
    """Importance accumulation over layers, SELECT, pruned layers."""

    SEED = SEED_ATTN_LAYERS
    CYCLE_LIMIT = 900_000

    def layer(self, job, c, **kw):
        return self.attn_descs(job, c, **kw) + self.outputs_out(job, c, imp=False) + [D.fence(job)]

    def layer_job(self, job, warmup, t, h, dim, k_tokens, k_heads):
        body = [D.imp_clear(job, t, h, warmup)]
        for _ in range(2):
            c = self.place(self.random_case(h, dim, t, imp=True))
            body += self.layer(job, c)
        body += [D.select(job, 1, k_heads, src="heads"), D.select(job, 0, k_tokens),
                 D.fence(job)]
        # Layers on the selected slot: its COUNT and HEAD_MASK size the work
        # area (the placement takes the largest case: every candidate kept).
        c3 = self.random_case(h, dim, t, imp=True, tokens=list(range(t)),
                              head_mask=(1 << h) - 1)
        body += self.layer(job, self.place(c3), slot=0, write_slot=False)
        c4 = self.random_case(h, dim, t, imp=True, nibble=True, tokens=list(range(t)),
                              head_mask=(1 << h) - 1, l_thr=f32_bits(1.6))
        body += self.layer(job, self.place(c4), slot=0, write_slot=False)
        body += [D.imp_store(job, self.img_addr, fence=True),
                 self.image_out(job, 1, fence=True)[0],
                 self.slot_out(job, 2, 0)[0], self.slot_out(job, 3, 1)[0]]
        return body

    async def body(self):
        cfg = self.cfg
        await self.load_table()
        await self.log_desc()
        h, dim, t = cfg.max_heads, 16, 40
        for job, warmup in ((0x71, 2), (0x72, 3)):
            body = self.layer_job(job, warmup, t, h, dim, k_tokens=t // 2, k_heads=h - 1)
            what = f"layer job {job:#x} (warm-up {warmup})"
            self.logger.info(what)
            await self.run_attn_job(job, body, what)
            imp = self.model.imp
            self.logger.info(f"{what}: model layer count {imp.l}")
            self.sb.expect(imp.l == 4, f"{what}: model layer count {imp.l}, four layers")
            if self.halted:
                break
