"""IMP_LOAD: the table image read from the scratchpad sets every field.

Images built here (random T, H, W and L with L at or above W so that
selects prune, random not-pruned bits, scores including negative values,
+inf and the canonical NaN, which rank above every non-negative score) are
copied into the scratchpad and loaded; a token select and a head select
follow, then IMP_STORE and a copy to memory. Checks: the stored image
equals the loaded one except for the not-pruned bits the selects cleared
(computed here), the slots follow the rank rule over the loaded candidates,
and the memory image matches the model.
"""

import struct

import numpy as np
import pyuvm

from env.nh_select_test import NhSelectTest, rank_select
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_IMP_LOAD = 0x10AD


@pyuvm.test()
class TestImpLoad(NhSelectTest):
    """Table image loaded, selected on, stored back."""

    SEED = SEED_IMP_LOAD
    CYCLE_LIMIT = 300_000

    def make_image(self):
        cfg, rng = self.cfg, self.rng
        t = int(rng.integers(cfg.max_tokens // 2, cfg.max_tokens + 1))
        h = int(rng.integers(2, cfg.max_heads + 1))
        w = int(rng.integers(0, 3))
        layers = w + int(rng.integers(0, 3))
        tok_np = (rng.random(cfg.max_tokens) < 0.7) & (np.arange(cfg.max_tokens) < t)
        head_np = (rng.random(cfg.max_heads) < 0.8) & (np.arange(cfg.max_heads) < h)
        head_np[0] = True
        tok = rng.random(cfg.max_tokens).astype(np.float32).view(np.uint32).copy()
        special = [0xBF800000, 0x7F800000, 0x7FC00000, 0x80000000]
        pos = rng.choice(t, 6, replace=False)
        tok[pos[:4]] = special
        head = rng.random(cfg.max_heads).astype(np.float32).view(np.uint32).copy()
        img = bytearray(struct.pack("<HBBB3x", t, h, w, layers))
        img += struct.pack("<H6x", sum(1 << i for i in np.flatnonzero(head_np)))
        img += np.packbits(tok_np, bitorder="little").tobytes()
        img += head.astype("<u4").tobytes() + tok.astype("<u4").tobytes()
        return dict(t=t, h=h, w=w, l=layers, tok_np=tok_np, head_np=head_np, tok=tok,
                    head=head, img=bytes(img))

    async def body(self):
        cfg = self.cfg
        for n in range(3):
            job = 0x50 + n
            im = self.make_image()
            k = int(self.rng.integers(1, max(2, int(im["tok_np"].sum()))))
            kh = int(self.rng.integers(1, cfg.max_heads + 1))
            body = [self.bytes_in(job, n % 4, im["img"], self.img_addr, fence=True),
                    D.imp_load(job, self.img_addr, fence=True),
                    D.select(job, 0, k), D.select(job, 1, kh, src="heads"),
                    D.imp_store(job, self.img_addr)]
            d0, s0 = self.slot_out(job, 1, 0, fence=True)
            d1, s1 = self.slot_out(job, 2, 1, fence=True)
            d2, img = self.image_out(job, 3, fence=True)
            body += [d0, d1, d2]
            rec, state = await self.run_job(job, body)
            self.sb.expect(state != D.RING_ST_HALTED, f"job {job} halted its ring")
            kept = rank_select(im["tok"], im["tok_np"], k)
            kept_h = rank_select(im["head"], im["head_np"], kh)
            mask_h = sum(1 << i for i in kept_h)
            self.expect_slot(s0, kept, sum(1 << i for i in np.flatnonzero(im["head_np"])),
                             f"job {job} token slot")
            self.expect_slot(s1, kept_h, mask_h, f"job {job} head slot")
            exp = bytearray(im["img"])
            tok_np = np.zeros(cfg.max_tokens, bool)
            tok_np[kept] = True
            struct.pack_into("<H", exp, 8, mask_h)
            exp[16:16 + cfg.max_tokens // 8] = np.packbits(tok_np, bitorder="little").tobytes()
            got = self.mem.read_bytes(img, self.image_bytes)
            self.sb.expect(got == bytes(exp), f"job {job}: stored image differs from the loaded "
                           f"one with the selects' not-pruned bits (first difference at "
                           f"{next((i for i in range(len(exp)) if got[i] != exp[i]), None)})")
            self.check_all(f"memory after job {job}")
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
