"""SELECT during and after the warm-up layers.

IMP_CLEAR sets the warm-up count W = 2 (the layer count L starts at 0):
token and head selects keep every candidate and clear no not-pruned bit.
The attention sequencer, which advances L, is not built, so the test
advances L the way a software checkpoint would: IMP_STORE, a scratchpad
copy of a header with L = 1 over the image's header, IMP_LOAD (still in
warm-up: every candidate kept), then L = 2 = W (the next selects prune to
exactly k). A job with W = 0 prunes at its first select. Every slot is
checked against the rule computed here and the memory image against the
model.
"""

import struct

import numpy as np
import pyuvm

from env.nh_select_test import NhSelectTest, rank_select
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_SEL_WARMUP = 0x3A2B
WARMUP = 2


@pyuvm.test()
class TestSelectWarmup(NhSelectTest):
    """Warm-up keeps every candidate; pruning starts at L = W."""

    SEED = SEED_SEL_WARMUP
    CYCLE_LIMIT = 300_000

    async def body(self):
        cfg, rng = self.cfg, self.rng
        t = cfg.max_tokens - int(rng.integers(0, 16))
        h = cfg.max_heads
        tok = rng.random(t).astype(np.float32)
        head = rng.random(h).astype(np.float32)
        k, kh = t // 4, max(1, h // 2)
        hdr = [struct.pack("<HBBB3x", t, h, WARMUP, layers) for layers in (1, 2)]
        job = 0x60
        body = [D.imp_clear(job, t, h, WARMUP),
                self.f32_in(job, 0, tok, 0x000),
                self.f32_in(job, 1, head, 0x800),
                self.bytes_in(job, 2, hdr[0] + hdr[1], 0x900),
                D.fence(job),
                D.imp_add(job, 0x000, 0, t), D.imp_add(job, 0x800, 0, h, src="heads"),
                D.select(job, 0, k), D.select(job, 1, kh, src="heads"),
                D.imp_store(job, self.img_addr, fence=True)]
        outs = []
        for layers in (1, 2):
            body += [D.dma(job, 3, "s2s", 0x900 + 8 * (layers - 1), self.img_addr, 8,
                           fence=True),
                     D.imp_load(job, self.img_addr, fence=True),
                     D.select(job, 1 + layers, k),
                     D.imp_store(job, self.img_addr)]
        # Slots: 0 token and 1 head selects at L = 0; 2 at L = 1; 3 at L = W.
        for slot in range(4):
            desc, addr = self.slot_out(job, slot % 2, slot, fence=True)
            body.append(desc)
            outs.append(addr)
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, "the warm-up job halted its ring")
        all_t = list(range(t))
        all_h = (1 << h) - 1
        self.expect_slot(outs[0], all_t, all_h, "token select at L = 0 < W")
        self.expect_slot(outs[1], list(range(h)), all_h, "head select at L = 0 < W")
        self.expect_slot(outs[2], all_t, all_h, "token select at L = 1 < W")
        kept = rank_select(tok.view(np.uint32), [True] * t, k)
        self.expect_slot(outs[3], kept, all_h, "token select at L = W")
        self.check_all("memory after the warm-up job")

        job = 0x61
        body = [D.imp_clear(job, t, h, 0), self.f32_in(job, 0, tok, 0x000),
                D.fence(job), D.imp_add(job, 0x000, 0, t), D.select(job, 0, k)]
        desc, addr = self.slot_out(job, 1, 0, fence=True)
        body.append(desc)
        await self.run_job(job, body)
        self.expect_slot(addr, kept, all_h, "token select with W = 0")
        self.check_all("memory after the job without warm-up")
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
