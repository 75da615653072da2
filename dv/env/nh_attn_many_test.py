"""Base class of the MANY (prefill) ATTN top-level tests: the model's prefill
path on (the set of MANY commands that ``ATTN_MANY`` names), cases of many
queries (NQ rows of Q and O, Q_POS0, the causal mask), their placement,
descriptors and output copies, the choice of a NIBBLE threshold that flags
none, some or all of the (query, head) rows, and the MAC count of a
command."""

import dataclasses

import numpy as np

from env.nh_attn_test import AttnCase, NhAttnTest, f32_bits
from env.nh_axi_read_counter import NhAxiReadCounter
from env.nh_vec_test import image_words
from model import nh_attn_model as am
from model import nh_desc as D
from model import nh_vec


@dataclasses.dataclass
class ManyCase(AttnCase):
    """An ATTN case with ``nq`` query rows (``q`` is [NQ, H, D])."""

    nq: int = 1
    q_pos0: int = 0
    causal: bool = False
    many: bool = True
    kv_stream: bool = False  # KV_STREAM: K and V streamed (MANY only)

    def fields(self):
        """The decoded-descriptor fields the model's helpers take."""
        return dict(many=self.many, nq=self.nq, h=self.h, dim=self.dim, nibble=self.nibble,
                    imp=self.imp, t=self.t, causal=self.causal, q_pos0=self.q_pos0,
                    kl_tokens=self.tokens is not None, kl_heads=self.head_mask is not None,
                    out_fmt=D.OUT_BF16 if self.out_fmt == "bf16" else D.OUT_INT8,
                    kv_stream=self.kv_stream, k=self.k_mem, v=self.v_mem, k_tstride=self.k_ts,
                    v_tstride=self.h * self.dim)


class NhAttnManyTest(NhAttnTest):
    """NhAttnTest with the model's MANY path on and helpers for MANY jobs.

    ``ATTN_MANY`` is the model's ``attn_many``: "dense" (the default) runs
    MANY as this release's sequencer builds it (without NIBBLE and IMP_EN,
    which complete with DESC_ERR), True every MANY command as the attention
    sequencer page specifies it (a test of MANY with NIBBLE or IMP_EN)."""

    ATTN_MANY = "dense"

    def make_model(self):
        model = super().make_model()
        model.cfg = dataclasses.replace(model.cfg, attn_many=self.ATTN_MANY)
        return model

    # ------------------------------------------------------------ operands
    def random_many_case(self, h, dim, t, nq, tokens=None, head_mask=None, **kw):
        rng = self.rng
        q = rng.integers(-128, 128, (nq, h, dim))
        k = rng.integers(-128, 128, (t, h, dim))
        v = rng.integers(-128, 128, (t, h, dim))
        kw.setdefault("scale", float(np.float32(1.0 / (np.sqrt(dim) * 1500.0))))
        return ManyCase(h, dim, t, q, k, v, tokens=tokens, head_mask=head_mask, nq=nq, **kw)

    def table(self):
        table = nh_vec.FunctionTable()
        table.words[:] = np.array(image_words(), dtype=np.uint64)
        table.loaded = [True] * D.FTAB_REGIONS
        return table

    def kept(self, c):
        tokens = np.arange(c.t) if c.tokens is None else np.asarray(c.tokens, dtype=np.int64)
        heads = [x for x in range(c.h) if c.head_mask is None or x >= am.MASK_HEADS
                 or c.head_mask >> x & 1]
        return tokens, np.asarray(heads, dtype=np.int64)

    def many_result(self, c):
        """The model's numerics of the case (used to choose thresholds and
        to count MACs, never as the expected image: that is the model's
        run of the whole job)."""
        params = am.AttnParams(f32_bits(c.scale), c.l_thr, f32_bits(c.out_scale), c.q_zp,
                               c.k_zp, c.v_zp, c.out_zp)
        tokens, heads = self.kept(c)
        keys = dict(zip(("k_hi", "k_lo"), am.split_planes(c.k))) if c.nibble else dict(k=c.k)
        return am.compute_many(self.table(), params, c.q, c.v, tokens, heads, self.model.cfg,
                               causal=c.causal, q_pos0=c.q_pos0, **keys)

    def threshold(self, c, kind):
        """L_THR (FP32 bits) flagging no row ('none'), every row ('all') or
        about half of the rows ('some') of a NIBBLE case, from the high-plane
        normalizers of its (query, head) rows that have an unmasked key."""
        return self.threshold_of(c, kind)[0]

    def threshold_of(self, c, kind):
        """(L_THR, the kind it gives): 'some' gives 'all' when the rows have
        fewer than two distinct normalizers (one row, or equal rows)."""
        if kind == "none":
            return 0x7F800000, kind
        c.l_thr = 0x7F800000
        res = self.many_result(c)
        live = res.m_hi.reshape(-1) != am.NEG_INF
        vals = np.unique(res.l_hi.reshape(-1)[live].view(np.float32).astype(np.float64))
        if kind == "all" or vals.size < 2:
            return f32_bits(0.5), "all"
        mid = vals.size // 2
        return f32_bits((vals[mid - 1] + vals[mid]) / 2), kind

    def macs(self, c):
        """MACs of QK^T and PV over the kept tokens and heads, every query
        row against every kept key (the target's dense count)."""
        tokens, heads = self.kept(c)
        return 2 * c.nq * tokens.size * heads.size * c.dim

    # ------------------------------------------------------------ placement
    def place_many(self, c, base=0, fresh_mem=True):
        """Memory for K, V (or the planes) and scratchpad addresses for the
        work area, Q, the parameter record and O of NQ rows, from ``base``
        on; raises ValueError when they do not fit below the table staging
        area."""
        cfg = self.model.cfg
        row = c.h * c.dim
        if fresh_mem:
            if c.nibble:
                hi, lo = am.pack_planes(c.k)
                c.k_ts = row // 2 + 8 * int(self.rng.integers(0, 2))
                c.k_mem = self.put_rows(hi, c.k_ts)
                c.klo_mem = self.put_rows(lo, c.k_ts)
            else:
                c.k_ts = row + 8 * int(self.rng.integers(0, 2))
                c.k_mem = self.put_rows((c.k & 0xFF).astype(np.uint8).reshape(c.t, row), c.k_ts)
            c.v_mem = self.put_rows((c.v & 0xFF).astype(np.uint8).reshape(c.t, row), row)
        c.work = -(-base // 64) * 64
        c.work_bytes = am.work_bytes(c.fields(), cfg, c.kept_tokens, c.kept_heads)
        c.q_sp = -(-(c.work + c.work_bytes) // 64) * 64
        c.par_sp = c.q_sp + -(-(c.nq * row) // 8) * 8
        c.o_sp = c.par_sp + 16
        c.o_stride = -(-c.o_bytes() // 8) * 8
        if c.o_sp + c.nq * c.o_stride > self.attn_top:
            raise ValueError(f"MANY case H={c.h} D={c.dim} T={c.t} NQ={c.nq} does not fit "
                             "the scratchpad")
        return c

    # ------------------------------------------------------------ KV_STREAM
    def resident_fits(self, c):
        """True when the same command without KV_STREAM fits below the
        scratchpad's data top at the case's WORK (Q, parameters and O
        after its work area, as ``place_many`` lays them out)."""
        f = dict(c.fields(), kv_stream=False)
        size = am.work_bytes(f, self.model.cfg, c.kept_tokens, c.kept_heads)
        q_sp = -(-(c.work + size) // 64) * 64
        o_sp = q_sp + -(-(c.nq * c.h * c.dim) // 8) * 8 + 16
        return o_sp + c.nq * c.o_stride <= self.attn_top

    def check_reads(self, c, first_rd, what, ok=True):
        """K and V read bytes and bursts (read bursts from ``first_rd`` of
        the memory agent's log on) of a command with KV_STREAM against the
        attention sequencer page's traffic formula (section "Streamed keys
        and values (KV_STREAM)": for each pair (block b, kept head h) the
        D-byte rows of head h of the positions [0, n_b) of K twice and of V
        once, each row in the bursts of the burst split rule); none when
        ``ok`` is False (a command that fails its descriptor checks)."""
        cfg = self.cfg
        counter = NhAxiReadCounter(self.mem, cfg.beat_bytes, self.model.cfg.max_burst_beats)
        beat = cfg.beat_bytes
        # From the beat holding the tensor's first byte (memory allocations
        # are 64-byte aligned, so no other tensor shares that beat).
        ranges = {"K": (c.k_mem - c.k_mem % beat, c.k_mem + c.t * c.k_ts),
                  "V": (c.v_mem - c.v_mem % beat, c.v_mem + c.t * c.h * c.dim)}
        got = counter.count(ranges, start=first_rd)
        want = {"K": (0, 0), "V": (0, 0)}
        if ok:
            tokens, heads = self.kept(c)
            k_rows, v_rows = [], []
            for _, rows in am.stream_fetch_rows(c.fields(), self.model.cfg, tokens, heads):
                k_rows += rows["k"] * 2
                v_rows += rows["v"]
            want = {"K": counter.expect_rows(k_rows), "V": counter.expect_rows(v_rows)}
        for name in ("K", "V"):
            self.sb.expect(got[name] == want[name], f"{what}: {name} read (bytes, bursts) "
                           f"{got[name]}, the traffic formula gives {want[name]}")
        return got

    # ------------------------------------------------------------ descriptors
    def many_descs(self, job, c, slot=0, k_chan=0, v_chan=1, fill_o=True, write_slot=True,
                   q_in=True):
        """Descriptors that bring Q (unless ``q_in`` is False: an earlier
        command wrote it), the parameter record and (unless ``write_slot``
        is False) the keep-list slot in and run the MANY ATTN; ``fill_o``
        True fills the O rows with random bytes first, given as bytes with
        those bytes."""
        row = c.h * c.dim
        body = []
        if write_slot and (c.tokens is not None or c.head_mask is not None):
            body.append(self.bytes_in(job, 2, D.keep_slot(c.tokens or [], c.head_mask or 0),
                                      self.slot_addr(slot)))
        par = D.attn_params(f32_bits(c.scale), c.l_thr, f32_bits(c.out_scale), c.q_zp, c.k_zp,
                            c.v_zp, c.out_zp)
        if q_in:
            body.append(self.bytes_in(job, 3, (c.q.reshape(-1) & 0xFF).astype(np.uint8).tobytes(),
                                      c.q_sp))
        body.append(self.bytes_in(job, 2, par, c.par_sp))
        if fill_o is not False:
            fill = self.fill_random(c.nq * c.o_stride) if fill_o is True else fill_o
            body.append(self.bytes_in(job, 3, fill, c.o_sp))
        body.append(D.fence(job))
        body.append(self.many_attn(job, c, slot, k_chan, v_chan))
        return body

    def many_attn(self, job, c, slot=0, k_chan=0, v_chan=1):
        hdr = {}
        if c.tokens is not None or c.head_mask is not None:
            hdr = dict(kl=slot, kl_tokens=c.tokens is not None, kl_heads=c.head_mask is not None)
        return D.attn(job, c.h, c.dim, c.t, c.q_sp, c.o_sp, c.o_stride, c.k_mem, c.v_mem,
                      c.work, c.par_sp, nq=c.nq, q_pos0=c.q_pos0, many=True, causal=c.causal,
                      nibble=c.nibble, imp=c.imp, out_fmt=c.out_fmt, k_chan=k_chan,
                      v_chan=v_chan, k_lo=c.klo_mem, k_tstride=c.k_ts, v_tstride=c.h * c.dim,
                      kv_stream=c.kv_stream, **hdr)

    def many_outputs_out(self, job, c, imp=None):
        """Fenced copies of the NQ rows of O and, with IMP_EN, of the table
        image to fresh memory; their (lo, hi) memory ranges in
        ``out_ranges``."""
        nbytes = c.nq * c.o_stride
        out, dst = self.spad_out(job, 1, c.o_sp, nbytes, fence=True)
        body = [out]
        self.out_ranges = [(dst, dst + nbytes)]
        if c.imp if imp is None else imp:
            img, dst = self.image_out(job, 1, fence=True)
            body += [D.imp_store(job, self.img_addr, fence=True), img]
            self.out_ranges.append((dst, dst + self.image_bytes))
        return body

    def describe(self, c):
        return (f"H={c.h} D={c.dim} T={c.t} NQ={c.nq} Q_POS0={c.q_pos0} causal={int(c.causal)} "
                f"kept {c.kept_tokens} tokens, {c.kept_heads} heads, NIBBLE={int(c.nibble)} "
                f"IMP_EN={int(c.imp)} KV_STREAM={int(c.kv_stream)} {c.out_fmt}")
