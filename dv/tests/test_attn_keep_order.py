"""Single-query ATTN whose keep list is out of order across the boundary of
two fetch chunks, against the model.

Each chunk of ``RC`` kept tokens is a gather window (FIRST = ``c*RC``), and
the window of chunk 1 compares list entry ``RC-1`` with its first entry
``RC``; the list ascends inside each chunk. Jobs (DESC at log severity, so
that every job runs; each with IMP_CLEAR, the ATTN with IMP_EN, O filled
with known bytes before, and O and the table image copied out after):

* the list descends from entry ``RC-1`` to entry ``RC``: the command ends
  with the DMA's DESC_ERR;
* the list repeats a token at entries ``RC-1`` and ``RC``: DESC_ERR;
* control: the same tokens in ascending order: OK with the model's O and
  tables.

For each failing job: the record's status and the memory image (O and the
table image copies included) against the model; besides, independently of
the model, O holds exactly the bytes written before the ATTN and the table
image equals a copy taken before the ATTN in the same job (neither O nor
the tables are written, and the layer count does not move); the fault
record after the job is the DMA's NH_FLT_DESC with the ATTN's job id, as
the model gives it, with ``flt_info`` the MEM field of a K or V fetch (K or
V: the sub-commands fetch with MEM = K or V when they gather).
"""

import numpy as np
import pyuvm

from env.nh_attn_test import NhAttnTest
from model import nh_attn_model as am
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_ATTN_KEEP_ORDER = 0xA70D


@pyuvm.test()
class TestAttnKeepOrder(NhAttnTest):
    """A keep list out of order across two chunks: DESC_ERR, nothing written."""

    SEED = SEED_ATTN_KEEP_ORDER
    CLOCK_RATIO = None
    CYCLE_LIMIT = 600_000

    @staticmethod
    def _descend(good, rc):
        # Chunk 0: good[1..rc]; chunk 1: good[0] then the rest, ascending
        # inside each chunk, entry rc (good[0]) below entry rc-1.
        return good[1:rc + 1] + [good[0]] + good[rc + 1:]

    async def run_case(self, job, kind, t, tokens):
        cfg = self.cfg
        c = self.random_case(cfg.max_heads, 16, t, tokens=tokens, imp=True,
                             q_zp=int(self.rng.integers(-4, 5)),
                             k_zp=int(self.rng.integers(-4, 5)),
                             v_zp=int(self.rng.integers(-4, 5)))
        self.place(c)
        o_fill = self.fill_random(c.o_stride)
        body = [D.imp_clear(job, t, c.h, 0)]
        before, before_mem = self.image_out(job, 1, fence=True)
        body += [D.imp_store(job, self.img_addr, fence=True), before]
        body.append(self.bytes_in(job, 3, o_fill, c.o_sp, fence=True))
        body += self.attn_descs(job, c, slot=1, fill_o=False)
        body += self.outputs_out(job, c)
        what = f"job {job:#x} ({kind}: list {tokens})"
        self.logger.info(what)
        await self.clear_faults()
        want = D.ST_OK if kind == "ascend" else D.ST_DESC_ERR
        await self.run_attn_job(job, body, what, expect=want)
        if self.halted:
            return False
        o_got = self.mem.read_bytes(self.out_ranges[0][0], c.o_stride)
        img_got = self.mem.read_bytes(*self.range_of(self.out_ranges[1]))
        img_before = self.mem.read_bytes(before_mem, self.image_bytes)
        if want == D.ST_DESC_ERR:
            self.sb.expect(o_got == bytes(o_fill), f"{what}: O was written")
            self.sb.expect(img_got == img_before, f"{what}: the importance tables or the "
                           "layer count changed")
            got = await self.check_fault_record(f"fault record after {what}")
            self.sb.expect(got["valid"] == 1 and got["src"] == D.FLT_DESC and got["job"] == job,
                           f"{what}: first-error capture {got}, the DMA's DESC of job {job:#x}")
            self.sb.expect(got["info"] in (c.k_mem, c.v_mem),
                           f"{what}: DESC info {got['info']:#x}, neither K ({c.k_mem:#x}) nor V "
                           f"({c.v_mem:#x})")
        else:
            self.sb.expect(img_got != img_before, f"{what}: the tables did not change")
            res = self.attn_result()
            self.sb.expect(res is not None and res.tok_delta.size == len(tokens),
                           f"{what}: the model ran no ATTN over the list")
        return True

    def range_of(self, rng):
        lo, hi = rng
        return lo, hi - lo

    async def body(self):
        cfg = self.cfg
        rc = am.fetch_rows(self.model.cfg)
        await self.load_table()
        await self.log_desc()
        t = 2 * rc + 12
        tokens = sorted(int(i) for i in self.rng.choice(t, rc + 3, replace=False))
        cases = [
            ("descend", self._descend(tokens, rc)),
            ("repeat", tokens[:rc] + [tokens[rc - 1]] + tokens[rc + 1:]),
            ("ascend", tokens),
        ]
        for n, (kind, lst) in enumerate(cases):
            pair = lst[rc - 1:rc + 1]
            order_ok = bool(np.all(np.diff(lst[:rc]) > 0) and np.all(np.diff(lst[rc:]) > 0))
            if not order_ok:
                raise ValueError(f"{kind}: the list must ascend inside each chunk")
            self.logger.info(f"{kind}: entries {rc - 1} and {rc}: {pair}, "
                             f"{cfg.max_heads} heads")
            if not await self.run_case(0x30 + n, kind, t, lst):
                break  # the ring halted: already a failure
