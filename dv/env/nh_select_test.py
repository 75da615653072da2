"""Base class of the top-level tests of the importance tables, the top-k
selector, gather, scatter and keep-list compute."""

import struct

import numpy as np

from env.nh_base_test import NhBaseTest
from env.nh_engine_monitor import NhEngineMonitor
from model import nh_desc as D


def rank_select(scores, cand, k):
    """Independent selection rule (Descriptors, jobs and numerics,
    "SELECT-class commands"): stable sort by score descending (unsigned
    bit patterns) then index ascending, the first ``k``, indices sorted."""
    idx = [i for i in range(len(scores)) if cand[i]]
    order = sorted(idx, key=lambda i: (-int(scores[i]), i))
    return sorted(order[:k])


class NhSelectTest(NhBaseTest):
    """Scratchpad layout and helpers shared by the SELECT, gather and
    keep-list tests.

    Keep-list slots 0..3 sit at the top of the scratchpad, one slot per
    ``2 ** kl_shift`` bytes (large enough for MAX_TOKENS indices); the table
    image and score vectors sit below them; the rest is data.
    """

    SLOTS_USED = 4
    RING_SIZES = (64, 16)

    def build_phase(self):
        super().build_phase()
        cfg = self.cfg
        slot_bytes = D.KL_HDR_BYTES + 2 * cfg.max_tokens
        self.kl_shift = max(D.KL_SHIFT_MIN, (slot_bytes - 1).bit_length())
        self.kl_base = cfg.spad_bytes - (self.SLOTS_USED << self.kl_shift)
        self.image_bytes = D.image_bytes(cfg.max_tokens, cfg.max_heads)
        self.img_addr = self.kl_base - ((self.image_bytes + 63) // 64 * 64)
        self.vec_addr = self.img_addr - 4 * cfg.max_tokens
        self.data_top = self.vec_addr
        self.engines = None

    async def bring_up(self, enable=True):
        if self.engines is None:
            self.engines = NhEngineMonitor(self.dut, self.env.clocks).start()
        await super().bring_up(enable)
        await self.reg_wr(D.REG_KL_BASE, self.kl_base)
        await self.reg_wr(D.REG_KL_SHIFT, self.kl_shift)

    # ------------------------------------------------------------ layout
    def slot_addr(self, slot):
        if not 0 <= slot < self.SLOTS_USED:
            raise ValueError("the tests use keep-list slots 0..3")
        return self.kl_base + (slot << self.kl_shift)

    # ------------------------------------------------------------ descriptors
    def f32_in(self, job, chan, values, spad, **hdr):
        """DMA of FP32 values (or raw uint32 bit patterns) from fresh memory
        to scratchpad ``spad``."""
        values = np.asarray(values)
        data = (values.astype("<u4") if values.dtype == np.uint32
                else values.astype("<f4")).tobytes()
        src = self.builder.put(data, offset=int(self.rng.integers(0, 8)) * 4)
        return D.dma(job, chan, "rd", src, spad, len(data), **hdr)

    def bytes_in(self, job, chan, data, spad, **hdr):
        src = self.builder.put(bytes(data), offset=int(self.rng.integers(0, 8)))
        return D.dma(job, chan, "rd", src, spad, len(data), **hdr)

    def spad_out(self, job, chan, spad, nbytes, **hdr):
        """DMA of scratchpad bytes to fresh memory: (descriptor, address).
        The memory image comparison with the model then covers them."""
        dst = self.builder.alloc(nbytes + 8, offset=int(self.rng.integers(0, 8)))
        return D.dma(job, chan, "wr", dst, spad, nbytes, **hdr), dst

    def slot_out(self, job, chan, slot, count=None, **hdr):
        """DMA of a slot's header and ``count`` indices (MAX_TOKENS by
        default: the bytes past the list keep what was there)."""
        count = self.cfg.max_tokens if count is None else count
        return self.spad_out(job, chan, self.slot_addr(slot), D.KL_HDR_BYTES + 2 * count, **hdr)

    def image_out(self, job, chan, **hdr):
        return self.spad_out(job, chan, self.img_addr, self.image_bytes, **hdr)

    # ------------------------------------------------------------ jobs
    async def run_job(self, job, body, ring=0, **job_kw):
        """One job: submitted, waited for; returns (record address, ring
        state)."""
        descs, rec = self.builder.job(job, body, ring=ring, **job_kw)
        await self.submit(ring, descs)
        _, state = await self.wait_ring(ring)
        await self.wait_quiet(16)
        return rec, state

    def read_slot_mem(self, addr):
        """(COUNT, HEAD_MASK, zero word, indices) of a slot copied to memory."""
        count, mask, zero = struct.unpack("<HHI", self.mem.read_bytes(addr, 8))
        idx = list(struct.unpack(f"<{count}H", self.mem.read_bytes(addr + 8, 2 * count)))
        return count, mask, zero, idx

    def expect_slot(self, addr, indices, head_mask, what):
        """The slot copied to ``addr`` against an independent expectation."""
        count, mask, zero, idx = self.read_slot_mem(addr)
        self.sb.compare_fields(
            {"count": count, "head_mask": mask, "zero": zero, "indices": idx},
            {"count": len(indices), "head_mask": head_mask, "zero": 0,
             "indices": [int(i) for i in indices]}, what)

    def select_spans(self):
        """(issue, completion, opcode, status) of every SELECT-engine command."""
        return self.engines.spans(D.ENG_SELECT)

    def check_all(self, what):
        """Every record placed so far and the memory image against the model."""
        self.model.run()
        for rec, job, _ in self.builder.records:
            status = next((r.status for r in self.model.records if r.addr == rec), None)
            if status is not None:
                self.check_record(rec, job, status)
        self.check_memory(what)
