"""Base class of the top-level tests of the attention sequencer's
sub-operations in the other units (attention sequencer page, "Extensions of
other units" and "VEC sub-operations"): the MATMUL extension fields and the
four VEC operations, run as ordinary commands of a job. The model's VEC
operations are on (the specification); each job copies its outputs and,
where a command updates them, the importance-table image back to memory, so
that the memory image comparison with the model covers them, and the tests
check the copied values against independent NumPy expectations besides."""

import dataclasses
import struct

import numpy as np

from env.nh_matmul_mode_test import NhMatmulModeTest
from env.nh_vec_test import image_words
from model import nh_desc as D
from model import nh_imp_model
from model import nh_vec


def round8(x):
    return -(-int(x) // 8) * 8


def f32_bits(x):
    return struct.unpack("<I", struct.pack("<f", float(x)))[0]


class NhAttExtTest(NhMatmulModeTest):
    """Scratchpad regions ``SA`` .. ``SACC`` below the table image and the
    keep-list slots, a function-table load, and ``run_body``: inputs in,
    commands, outputs out, one job, checked against the model."""

    SACC = 0x2000
    STATE = 0x2200
    TABLE_REGIONS = (1 << nh_vec.R_EXP2) | (1 << nh_vec.R_RECIP)

    def make_model(self):
        model = super().make_model()
        model.cfg = dataclasses.replace(model.cfg, vector_ops=True)
        return model

    def build_phase(self):
        super().build_phase()
        table_bytes = 8 * D.FTAB_SEGS * bin(self.TABLE_REGIONS).count("1")
        self.table_sp = (self.data_top - table_bytes) // 64 * 64
        if self.table_sp < self.STATE + 0x100:
            raise ValueError("the scratchpad regions of the test overlap the table image")

    def table_descs(self, job):
        """The exp and recip regions of the function-table image, loaded."""
        words = image_words()
        packed = []
        for g in range(D.FTAB_REGIONS):
            if self.TABLE_REGIONS >> g & 1:
                packed += words[g * D.FTAB_SEGS:(g + 1) * D.FTAB_SEGS]
        return [self.bytes_in(job, 0, nh_vec.image_bytes(packed), self.table_sp),
                nh_vec.ftab_load(job, self.TABLE_REGIONS, self.table_sp, fence=True)]

    async def run_body(self, job, name, inputs, commands, outputs, image=False, clear=None,
                       table=False):
        """One job: ``inputs`` (scratchpad address, bytes) brought in,
        ``clear`` (tokens, heads) an IMP_CLEAR, the function table, the
        ``commands``, then each of ``outputs`` (scratchpad address, bytes)
        and, with ``image``, the importance-table image copied to memory.
        Returns ({output address: bytes read back from memory}, the table
        image bytes or None, the record's status as the model gives it);
        ``model_out`` and ``model_img`` then hold the model's bytes."""
        body = []
        for i, (addr, data) in enumerate(inputs):
            body.append(self.bytes_in(job, i % 4, data, addr))
        if table:
            body += self.table_descs(job)
        if clear is not None:
            body.append(D.imp_clear(job, clear[0], clear[1]))
        body.append(D.fence(job))
        body += commands
        outs = []
        for i, (addr, nbytes) in enumerate(outputs):
            desc, mem = self.spad_out(job, i % 4, addr, nbytes, fence=True)
            body.append(desc)
            outs.append((addr, mem, nbytes))
        img_mem = None
        if image:
            body.append(D.imp_store(job, self.img_addr, fence=True))
            desc, img_mem = self.image_out(job, 1, fence=True)
            body.append(desc)
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, f"{name}: the job halted its ring")
        self.model.run()
        exp = next((r.status for r in self.model.records if r.addr == rec), None)
        self.check_record(rec, job, exp if exp is not None else D.ST_OK)
        self.check_all(f"memory after {name}")
        got = {addr: np.frombuffer(self.mem.read_bytes(mem, n), np.uint8)
               for addr, mem, n in outs}
        # The model's copies of the same bytes: a test compares its NumPy
        # expectation with them too, so that a failure of the design is
        # told apart from a disagreement of the two expectations.
        self.model_out = {addr: np.frombuffer(self.model.read(mem, n), np.uint8)
                          for addr, mem, n in outs}
        self.model_img = (np.frombuffer(self.model.read(img_mem, self.image_bytes), np.uint8)
                          if image else None)
        img = (np.frombuffer(self.mem.read_bytes(img_mem, self.image_bytes), np.uint8)
               if image else None)
        return got, img, exp

    def head_table(self, img):
        """The FP32 head scores of a table image copied to memory (image
        layout of Descriptors, jobs and numerics, IMP_STORE)."""
        cfg = self.cfg
        off = nh_imp_model.IMG_HDR + cfg.max_tokens // 8
        return np.frombuffer(img[off:off + 4 * cfg.max_heads].tobytes(), "<u4")

    def token_table(self, img):
        cfg = self.cfg
        off = nh_imp_model.IMG_HDR + cfg.max_tokens // 8 + 4 * cfg.max_heads
        return np.frombuffer(img[off:off + 4 * cfg.max_tokens].tobytes(), "<u4")
