"""Base class of the standalone vector-command tests (VEC, FTAB_LOAD)."""

import dataclasses
from pathlib import Path

import numpy as np

from env.nh_base_test import NhBaseTest
from model import nh_desc as D
from model import nh_vec

IMAGE = Path(__file__).resolve().parents[2] / "sw" / "ftab" / "nh_ftab_image.hex"


def image_words():
    """The function-table image that software loads (generator output)."""
    lines = IMAGE.read_text(encoding="ascii").splitlines()
    return [int(line, 16) for line in lines if line and not line.startswith("#")]


class NhVecTest(NhBaseTest):
    """NhBaseTest with the model's VEC and FTAB_LOAD on and helpers that move
    tensors between memory and the scratchpad around vector commands."""

    # The model's VEC operations (ModelConfig.vector_ops): on (the
    # specification), off (descriptor checks, FTAB_LOAD and FTAB status
    # only; a legal VEC completes with NO_ENGINE) or the set of OPs built
    # (nh_vec.VEC_OPS_BUILT for the vector unit of this release).
    VECTOR_OPS = True

    def make_model(self):
        model = super().make_model()
        model.cfg = dataclasses.replace(model.cfg, vector_ops=self.VECTOR_OPS)
        return model

    def load(self, job, data, spad, chan=0, **hdr):
        """DMA descriptor bringing ``data`` (bytes) from fresh memory to the
        scratchpad address ``spad``."""
        data = bytes(data)
        mem = self.builder.put(data)
        return D.dma(job, chan, "rd", mem, spad, len(data), **hdr)

    def store(self, job, spad, nbytes, chan=1, **hdr):
        """(DMA descriptor, memory address) writing ``nbytes`` of the
        scratchpad at ``spad`` back to fresh memory."""
        mem = self.builder.alloc(nbytes)
        return D.dma(job, chan, "wr", mem, spad, nbytes, **hdr), mem

    def table_load(self, job, spad, regions=0xF, words=None, chan=0):
        """Descriptors that bring the packed image of ``regions`` to ``spad``
        and load it (FTAB_LOAD fenced after the DMA)."""
        words = image_words() if words is None else words
        packed = []
        for g in range(D.FTAB_REGIONS):
            if regions >> g & 1:
                packed += words[g * D.FTAB_SEGS:(g + 1) * D.FTAB_SEGS]
        return [self.load(job, nh_vec.image_bytes(packed), spad, chan),
                nh_vec.ftab_load(job, regions, spad, fence=True)]

    async def run_job(self, job, body, what=None, status=None):
        """Run one job; check its record (``status``, or the model's when
        None) and the memory image against the model. Returns the record
        address."""
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet(16)
        if status is None:
            status = next(r.status for r in self.model.records if r.addr == rec)
        self.check_record(rec, job, status)
        self.check_memory(what or f"memory after job {job}")
        return rec

    def fp32_values(self, shape, spread=4):
        vals = self.rng.normal(size=shape) * np.exp2(self.rng.integers(-spread, spread + 1,
                                                                       size=shape))
        return vals.astype(np.float32)
