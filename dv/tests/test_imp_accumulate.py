"""Importance tables: IMP_CLEAR, IMP_ADD and IMP_STORE against the model.

One job clears the tables (random valid counts), adds several FP32 vectors
into overlapping token ranges and into the head scores, with back-to-back
IMP_ADDs of the same entries (each update rounded in order), values that
round, ties to even, values below 2^-126 (taken as zero) and large values
that overflow to infinity, then stores the table image and copies it to
memory. A second job clears with other counts and stores again: the image
shows the cleared state. The memory image (the stored tables) is compared
with the model byte for byte, the table header against the counts the
test programmed.
"""

import struct

import numpy as np
import pyuvm

from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_IMP_ACC = 0x1A0C


@pyuvm.test()
class TestImpAccumulate(NhSelectTest):
    """FP32 table updates in order, table image after IMP_STORE."""

    SEED = SEED_IMP_ACC
    CYCLE_LIMIT = 200_000

    def vectors(self, count):
        rng = self.rng
        kinds = [
            rng.random(count).astype(np.float32),
            (rng.random(count) * 1e-3).astype(np.float32),
            np.full(count, 2.0 ** -24, np.float32),  # rounds against 1.0: ties to even
            rng.integers(1, 0x007FFFFF, count).astype(np.uint32),  # zero exponent
            np.full(count, 3.0e38, np.float32),  # overflows to +inf when added twice
        ]
        return kinds

    async def body(self):
        cfg = self.cfg
        t = int(self.rng.integers(cfg.max_tokens // 2, cfg.max_tokens + 1))
        h = int(self.rng.integers(1, cfg.max_heads + 1))
        job = 0x21
        body = [D.imp_clear(job, t, h, int(self.rng.integers(0, 4)))]
        vec = 0x100  # data region of the scratchpad
        adds = []
        for n, values in enumerate(self.vectors(64)):
            first = int(self.rng.integers(0, t - 64))
            spad = vec + 256 * n
            body.append(self.f32_in(job, n % 4, values, spad, fence=True))
            # Two back-to-back updates of the same entries, then one shifted.
            adds += [D.imp_add(job, spad, first, 64), D.imp_add(job, spad, first, 64),
                     D.imp_add(job, spad + 4, first + 3, 60)]
        ones = np.ones(t, np.float32)
        body.append(self.f32_in(job, 0, ones[:min(t, 64)], vec + 0x500, fence=True))
        adds.append(D.imp_add(job, vec + 0x500, 0, min(t, 64)))
        heads = self.rng.random(cfg.max_heads).astype(np.float32)
        body.append(self.f32_in(job, 1, heads, vec + 0x600, fence=True))
        adds += [D.imp_add(job, vec + 0x600, 0, h, src="heads"),
                 D.imp_add(job, vec + 0x600, 0, h, src="heads")]
        # The updates wait for every load above (FENCE barrier).
        body.append(D.fence(job))
        body += adds
        body.append(D.imp_store(job, self.img_addr))
        out, img_mem = self.image_out(job, 2, fence=True)
        body.append(out)
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, "the accumulation job halted its ring")
        hdr = struct.unpack("<HBBB", self.mem.read_bytes(img_mem, 5))
        self.sb.expect(hdr[:2] == (t, h), f"image header {hdr}, expected T={t}, H={h}")
        self.check_all("tables after the updates")

        job = 0x22
        t2 = int(self.rng.integers(1, cfg.max_tokens + 1))
        body = [D.imp_clear(job, t2, 1, 0), D.imp_store(job, self.img_addr)]
        out, img2 = self.image_out(job, 3, fence=True)
        body.append(out)
        await self.run_job(job, body)
        self.check_all("tables after a second clear")
        scores = np.frombuffer(self.mem.read_bytes(img2, self.image_bytes)[16:], np.uint8)
        bits = np.unpackbits(scores[:cfg.max_tokens // 8], bitorder="little")
        self.sb.expect(int(bits.sum()) == t2 and not scores[cfg.max_tokens // 8:].any(),
                       "the cleared image does not show T not-pruned tokens and zero scores")
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
