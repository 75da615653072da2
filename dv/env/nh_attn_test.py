"""Base class of the ATTN top-level tests: the model's attention sequencer
on, scratchpad placement of the work area, Q, O and the parameter record,
K and V (or the nibble planes) in memory, the function-table load, and one
ATTN job with its outputs and importance tables copied back to memory so
that the memory image comparison with the model covers them."""

import dataclasses
import struct

import numpy as np

from env.nh_mem_config import NhMemConfig
from env.nh_select_test import NhSelectTest
from env.nh_vec_test import image_words
from model import nh_attn_model as am
from model import nh_desc as D
from model import nh_vec

OUT_SIZE = {"int8": 1, "bf16": 2}


def f32_bits(x):
    return struct.unpack("<I", struct.pack("<f", float(x)))[0]


@dataclasses.dataclass
class AttnCase:
    """One ATTN command's operands and placement."""

    h: int
    dim: int
    t: int
    q: np.ndarray  # [1, H, D] int8 values
    k: np.ndarray  # [T, H, D] int8 values
    v: np.ndarray
    tokens: object = None  # kept token list (None: no KL_TOKENS)
    head_mask: object = None  # HEAD_MASK (None: no KL_HEADS)
    nibble: bool = False
    imp: bool = False
    out_fmt: str = "int8"
    scale: float = 0.0
    l_thr: int = 0x7F800000  # +inf: no row flagged
    out_scale: float = 1.0 / 255
    q_zp: int = 0
    k_zp: int = 0
    v_zp: int = 0
    out_zp: int = 0
    # Placement, filled by ``place``.
    k_mem: int = 0
    v_mem: int = 0
    klo_mem: int = 0
    k_ts: int = 0
    work: int = 0
    q_sp: int = 0
    o_sp: int = 0
    o_stride: int = 0
    par_sp: int = 0
    work_bytes: int = 0

    @property
    def kept_tokens(self):
        return self.t if self.tokens is None else len(self.tokens)

    @property
    def kept_heads(self):
        if self.head_mask is None:
            return self.h
        return sum(1 for x in range(self.h) if x >= 16 or self.head_mask >> x & 1)

    def o_bytes(self):
        return self.h * self.dim * OUT_SIZE[self.out_fmt]


class NhAttnTest(NhSelectTest):
    """NhSelectTest with the model's ATTN on and helpers for ATTN jobs."""

    RING_SIZES = (64, 16)
    # Function-table regions loaded for ATTN (exp and recip), staged just
    # below the selector's area of the scratchpad.
    TABLE_REGIONS = (1 << nh_vec.R_EXP2) | (1 << nh_vec.R_RECIP)

    def mem_config(self):
        return NhMemConfig.stressed()

    def make_model(self):
        model = super().make_model()
        model.cfg = dataclasses.replace(model.cfg, attn_engine=True)
        return model

    def build_phase(self):
        super().build_phase()
        table_bytes = 8 * D.FTAB_SEGS * bin(self.TABLE_REGIONS).count("1")
        self.table_sp = (self.data_top - table_bytes) // 64 * 64
        self.attn_top = self.table_sp

    # ------------------------------------------------------------ operands
    def random_case(self, h, dim, t, tokens=None, head_mask=None, **kw):
        rng = self.rng
        q = rng.integers(-128, 128, (1, h, dim))
        k = rng.integers(-128, 128, (t, h, dim))
        v = rng.integers(-128, 128, (t, h, dim))
        kw.setdefault("scale", float(np.float32(1.0 / (np.sqrt(dim) * 1500.0))))
        return AttnCase(h, dim, t, q, k, v, tokens=tokens, head_mask=head_mask, **kw)

    def tokens_of(self, kind, t):
        """A random job's keep list of t tokens by kind (drawn from the
        test's generator): 0 none, 1 a random ascending subset, 2 every
        token, 3 one token."""
        rng = self.rng
        if kind == 0:
            return None
        if kind == 1:
            count = int(rng.integers(1, t + 1))
            return sorted(int(i) for i in rng.choice(t, count, replace=False))
        if kind == 2:
            return list(range(t))
        return [int(rng.integers(0, t))]

    def pass1_l(self, c):
        """High-plane normalizers ``l`` (as floats) of a NIBBLE case's rows,
        in kept-head order, from the model's numerics on the table image
        software loads: used to choose a threshold, not as a check."""
        table = nh_vec.FunctionTable()
        table.words[:] = np.array(image_words(), dtype=np.uint64)
        table.loaded = [True] * D.FTAB_REGIONS
        params = am.AttnParams(f32_bits(c.scale), c.l_thr, f32_bits(c.out_scale), c.q_zp, 0,
                               c.v_zp, c.out_zp)
        hi, lo = am.split_planes(c.k)
        tokens = np.arange(c.t) if c.tokens is None else np.asarray(c.tokens)
        heads = [x for x in range(c.h) if c.head_mask is None or c.head_mask >> x & 1]
        res = am.compute(table, params, c.q, c.v, tokens, heads, self.cfg.array_rows,
                         k_hi=hi, k_lo=lo)
        return res.l_hi.reshape(-1).view(np.float32)

    def table_descs(self, job):
        """The function-table load of the exp and recip regions (once after
        reset: the loaded bits persist across jobs)."""
        words = image_words()
        packed = []
        for g in range(D.FTAB_REGIONS):
            if self.TABLE_REGIONS >> g & 1:
                packed += words[g * D.FTAB_SEGS:(g + 1) * D.FTAB_SEGS]
        return [self.bytes_in(job, 0, nh_vec.image_bytes(packed), self.table_sp),
                nh_vec.ftab_load(job, self.TABLE_REGIONS, self.table_sp, fence=True)]

    async def log_desc(self):
        """DESC faults log only: a descriptor error (or NO_ENGINE) leaves its
        status in the record and the ring running, so that every job runs."""
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)

    async def load_table(self, job=0x01):
        """A job of its own that loads the exp and recip regions (so that an
        aborted ATTN job never holds the load)."""
        rec, state = await self.run_job(job, self.table_descs(job))
        self.sb.expect(state != D.RING_ST_HALTED, "the function-table load halted ring 0")
        self.check_all("memory after the function-table load")

    def place(self, c, base=0):
        """Memory for K, V (or the planes) and scratchpad addresses for the
        work area, Q, the parameter record and O, from ``base`` on; raises
        ValueError when they do not fit below the table staging area."""
        cfg = self.model.cfg
        row = c.h * c.dim
        if c.nibble:
            hi, lo = am.pack_planes(c.k)
            c.k_ts = row // 2 + 8 * int(self.rng.integers(0, 2))
            c.k_mem = self.put_rows(hi, c.k_ts)
            c.klo_mem = self.put_rows(lo, c.k_ts)
        else:
            c.k_ts = row + 8 * int(self.rng.integers(0, 2))
            c.k_mem = self.put_rows((c.k & 0xFF).astype(np.uint8).reshape(c.t, row), c.k_ts)
        c.v_mem = self.put_rows((c.v & 0xFF).astype(np.uint8).reshape(c.t, row), row)
        f = dict(many=False, nq=1, h=c.h, dim=c.dim, nibble=c.nibble, imp=c.imp, t=c.t)
        c.work = -(-base // 64) * 64
        c.work_bytes = am.work_bytes(f, cfg, c.kept_tokens, c.kept_heads)
        c.q_sp = -(-(c.work + c.work_bytes) // 64) * 64
        c.par_sp = c.q_sp + -(-row // 8) * 8
        c.o_sp = c.par_sp + 16
        c.o_stride = -(-c.o_bytes() // 8) * 8
        if c.o_sp + c.o_stride > self.attn_top:
            raise ValueError(f"ATTN case H={c.h} D={c.dim} T={c.t} does not fit the scratchpad")
        return c

    def put_rows(self, rows, stride):
        """Token rows (uint8 [T, width]) at ``stride`` bytes in fresh memory."""
        t, width = rows.shape
        img = self.fill_random(t * stride).reshape(t, stride)
        img[:, :width] = rows
        return self.builder.put(img.tobytes(), offset=8 * int(self.rng.integers(0, 4)))

    # ------------------------------------------------------------ descriptors
    def attn_descs(self, job, c, slot=0, k_chan=0, v_chan=1, fill_o=True, write_slot=True):
        """Descriptors that bring Q, the parameter record and (unless
        ``write_slot`` is False: a SELECT wrote it) the keep-list slot in and
        run the ATTN (no fence after it)."""
        row = c.h * c.dim
        body = []
        if write_slot and (c.tokens is not None or c.head_mask is not None):
            body.append(self.bytes_in(job, 2, D.keep_slot(c.tokens or [], c.head_mask or 0),
                                      self.slot_addr(slot)))
        par = D.attn_params(f32_bits(c.scale), c.l_thr, f32_bits(c.out_scale), c.q_zp, c.k_zp,
                            c.v_zp, c.out_zp)
        body += [self.bytes_in(job, 3, (c.q.reshape(-1) & 0xFF).astype(np.uint8).tobytes(),
                               c.q_sp),
                 self.bytes_in(job, 2, par, c.par_sp)]
        if fill_o:
            body.append(self.bytes_in(job, 3, self.fill_random(c.o_stride), c.o_sp))
        body.append(D.fence(job))
        hdr = {}
        if c.tokens is not None or c.head_mask is not None:
            hdr = dict(kl=slot, kl_tokens=c.tokens is not None, kl_heads=c.head_mask is not None)
        body.append(D.attn(job, c.h, c.dim, c.t, c.q_sp, c.o_sp, c.o_stride, c.k_mem, c.v_mem,
                           c.work, c.par_sp, nibble=c.nibble, imp=c.imp, out_fmt=c.out_fmt,
                           k_chan=k_chan, v_chan=v_chan, k_lo=c.klo_mem, k_tstride=c.k_ts,
                           v_tstride=row, **hdr))
        return body

    def outputs_out(self, job, c, imp=None):
        """Fenced copies of O and, with IMP_EN, of the table image to fresh
        memory (the memory comparison with the model covers them); their
        (lo, hi) memory ranges are left in ``out_ranges``."""
        out, dst = self.spad_out(job, 1, c.o_sp, c.o_stride, fence=True)
        body = [out]
        self.out_ranges = [(dst, dst + c.o_stride)]
        if c.imp if imp is None else imp:
            img, dst = self.image_out(job, 1, fence=True)
            body += [D.imp_store(job, self.img_addr, fence=True), img]
            self.out_ranges.append((dst, dst + self.image_bytes))
        return body

    async def run_attn_job(self, job, body, what, expect=D.ST_OK, **job_kw):
        """One job; checks the ring, the model's status, the record and the
        memory image. Returns True when the ring went on (not halted) and
        the record holds the expected status; ``halted`` tells whether the
        job halted the ring."""
        rec, state = await self.run_job(job, body, **job_kw)
        self.model.run()
        exp = next((r.status for r in self.model.records if r.addr == rec), None)
        self.sb.expect(exp == expect, f"{what}: model status {exp}, the test expects {expect}")
        self.halted = state == D.RING_ST_HALTED
        if self.halted:
            flt = await self.fault_record()
            self.sb.expect(False, f"{what}: job {job:#x} halted ring 0, fault record {flt}")
            return False
        ok = self.check_record(rec, job, expect)
        self.check_all(f"memory after {what}")
        return ok

    def attn_result(self):
        """The model's intermediates of the last ATTN it ran."""
        return getattr(self.model, "attn_last", None)

    def perf(self, engine):
        return D.REG_PERF_BUSY0 + 4 * engine
