"""Independent model of the sub-command expansion of the attention
sequencer, written from the attention sequencer page (sections "Terms",
"Work area", "Single query (decode)", "Order and overlap" and "Progressive
precision (refetch queue)") and the descriptor formats of "Descriptors,
jobs and numerics".

``expand`` maps one ATTN descriptor, its slot header, its parameter record
and the flags that the vector unit returns to:

* the ordered list of expected sub-commands, each a key such as
  ``("K", c)``, ``("PV", c)`` or ``("KL", h, c)``, its engine index (DMA0..3
  are 0..3, ARRAY 4, VECTOR 5) and its sixteen words (every field the page
  lists, the unlisted ones zero);
* the keys that may or may not be issued (``optional``);
* the dependency rules: for each key the events that must precede its
  offer (``("cpl", key)``: that sub-command completed; ``("iss", key)``:
  that sub-command was issued);
* the scratchpad words the sequencer writes before the first sub-command
  (column records and, with no kept token, the zero rows of the P buffer).

Where the page leaves a field open the reading taken here is named in a
comment and in the unit bench page of the test plan.
"""

import struct

from model import nh_desc as D

ENG_ARRAY = 4
ENG_VECTOR = 5
WORK_ALIGN = 64
DMA_MAX_LEN = 255

_ATT = D.parse_header(D._include_dir() / "nh_attn_defs.vh")


def _a(name):
    return _ATT["NH_AT_" + name]


def _lo(rng):
    return rng[1] if isinstance(rng, tuple) else rng


def _up(x, a):
    return (x + a - 1) // a * a


def _f32_bits(raw4):
    return struct.unpack("<I", raw4)[0]


class AttnPlan:
    """Expected expansion of one ATTN command (see the module text)."""

    def __init__(self, cfg, desc, slot_count=0, slot_mask=0xFFFF, param=bytes(16), flags=0,
                 kl_base=0, kl_shift=6):
        self.cfg = cfg
        w = D.words_of(desc)
        self.w = w
        g = D.get_field
        self.job = g(w, 0, D.HDR_JOB)
        self.kl_slot = g(w, 1, D.HDR_KL_SLOT)
        self.kl_en = g(w, 1, D.HDR_KL_EN)
        self.kl_tokens = g(w, 1, D.HDR_KL_TOKENS)
        self.kl_heads = g(w, 1, D.HDR_KL_HEADS)
        fw = D.ATTN_FLAGS_WORD
        self.nibble = g(w, fw, D.ATTN_NIBBLE)
        self.imp_en = g(w, fw, D.ATTN_IMP_EN)
        self.out_fmt = g(w, fw, D.ATTN_OUT_FMT)
        self.out_signed = g(w, fw, D.ATTN_OUT_SIGNED)
        self.k_chan = g(w, fw, D.ATTN_K_CHAN)
        self.v_chan = g(w, fw, D.ATTN_V_CHAN)
        self.h = g(w, D.ATTN_DIM_WORD, D.ATTN_H)
        self.d = g(w, D.ATTN_DIM_WORD, D.ATTN_D)
        self.t = g(w, D.ATTN_DIM_WORD, D.ATTN_T)
        self.q = w[D.ATTN_Q_WORD]
        self.o = w[D.ATTN_O_WORD]
        self.k_mem = w[D.ATTN_K_LO_WORD] | (g(w, D.ATTN_ADDR_HI_WORD, D.ATTN_K_HI) << 32)
        self.v_mem = w[D.ATTN_V_LO_WORD] | (g(w, D.ATTN_ADDR_HI_WORD, D.ATTN_V_HI) << 32)
        self.klo_mem = w[D.ATTN_KLO_LO_WORD] | (g(w, D.ATTN_ADDR_HI_WORD, D.ATTN_KLO_HI) << 32)
        self.k_ts = g(w, D.ATTN_STRIDE_WORD, D.ATTN_K_TSTRIDE)
        self.v_ts = g(w, D.ATTN_STRIDE_WORD, D.ATTN_V_TSTRIDE)
        self.work = w[D.ATTN_WORK_WORD]
        self.param_addr = w[D.ATTN_PARAM_WORD]
        self.scale = _f32_bits(param[0:4])
        self.l_thr = _f32_bits(param[4:8])
        self.out_scale = _f32_bits(param[8:12])
        self.q_zp, self.k_zp, self.v_zp, self.out_zp = param[12], param[13], param[14], param[15]
        self.slot = kl_base + (self.kl_slot << kl_shift)
        # Terms
        rows = cfg.array_rows
        self.rc = max(rows, 8)
        self.tp_count = slot_count if self.kl_tokens else self.t
        self.nc = (self.tp_count + self.rc - 1) // self.rc
        self.tp = max(self.nc, 1) * self.rc
        h = self.h
        self.km = 0
        for i in range(h):
            if not self.kl_heads or (slot_mask >> i) & 1 or i >= 16:
                self.km |= 1 << i
        self.pruned = self.km != (1 << h) - 1
        self.e = h * self.d
        self.ek = self.e // 2 if self.nibble else self.e
        # K buffer row stride: eight bytes past each token row.
        self.ks = self.ek + 8
        self.dk = self.d // 2 if self.nibble else self.d
        self.size = 2 if self.out_fmt == D.OUT_BF16 else 1
        self.flags = (flags & self.km) if self.nibble else 0
        self.u = self.km & ~self.flags
        self._regions()
        self.subs = []  # (key, engine, words)
        self.optional = set()
        self.alternatives = {}  # key -> other accepted words (fields the page leaves open)
        self.refetch_seq = []
        self.rules = {}  # key -> list of (event, key)
        self._build()

    # ------------------------------------------------------------ work area
    def _regions(self):
        h, rc, tp = self.h, self.rc, self.tp
        sizes = [("kbuf", 2 * rc * self.ks), ("vbuf", 2 * rc * self.e), ("score", 4 * h * tp),
                 ("lowscore", 4 * tp if self.nibble else 0), ("state", 8 * h),
                 ("pbuf", h * tp), ("opart", 4 * h * self.d), ("records", 32 * h)]
        base = self.work
        self.base = {}
        for name, size in sizes:
            self.base[name] = base
            if size:
                base = _up(base + size, WORK_ALIGN)
        self.work_end = self.base["records"] + 32 * h
        self.rec_qk = self.base["records"]
        self.rec_pv = self.base["records"] + 16 * h

    def n_c(self, c):
        return min(self.rc, self.tp_count - c * self.rc)

    def kbuf(self, c):
        return self.base["kbuf"] + (c % 2) * self.rc * self.ks

    def vbuf(self, c):
        return self.base["vbuf"] + (c % 2) * self.rc * self.e

    def record_words(self):
        """{word address: 64-bit value} of the column records."""
        out = {}
        for n in range(self.h):
            qk = self.rec_qk + 16 * n
            out[qk // 8] = 0
            out[qk // 8 + 1] = self.q_zp << 8
            pv = self.rec_pv + 16 * n
            out[pv // 8] = self.out_scale << 32
            out[pv // 8 + 1] = 0
        if self.tp_count == 0:
            # A zero word at the start of every head's P row (pruned heads
            # included, as the page says).
            for n in range(self.h):
                out[(self.base["pbuf"] + n * self.tp) // 8] = 0
        return out

    # ------------------------------------------------------- descriptors
    def _hdr(self, opcode):
        w = [0] * 16
        w[0] = opcode | (self.job << 8)
        return w

    def _w1(self, tokens, heads):
        v = 0
        if tokens or heads:
            v |= self.kl_slot | (1 << D.HDR_KL_EN)
        if tokens:
            v |= 1 << D.HDR_KL_TOKENS
        if heads:
            v |= 1 << D.HDR_KL_HEADS
        return v

    def _dma(self, chan, c, mem, spad, row_bytes, planes, mem_rs, spad_rs, plane_stride,
             heads):
        w = self._hdr(D.OP_DMA)
        tok = self.kl_tokens
        w[1] = self._w1(tok, heads)
        w[2] = chan | (D.DIR_RD << _lo(D.DMA_DIR)) | (DMA_MAX_LEN << _lo(D.DMA_MAX_LEN))
        if tok:
            w[2] |= (1 << D.DMA_GATHER) | (1 << _a("DMA_WINDOW"))
            w[14] = (c * self.rc) | (self.rc << 16)
            rows = self.t
        else:
            mem += c * self.rc * mem_rs
            rows = self.n_c(c)
        w[3] = mem & 0xFFFFFFFF
        w[4] = mem >> 32
        w[5] = spad
        w[6] = row_bytes | (rows << 16)
        w[7] = planes
        w[8] = mem_rs
        w[9] = plane_stride
        w[10] = spad_rs
        w[11] = plane_stride
        return w

    def k_desc(self, c):
        if self.pruned:
            w = self._dma(self.k_chan, c, self.k_mem, self.kbuf(c), self.dk, self.h, self.k_ts,
                          self.ks, self.dk, True)
        else:
            w = self._dma(self.k_chan, c, self.k_mem, self.kbuf(c), self.ek, 1, self.k_ts,
                          self.ks, 0, False)
        return w

    def v_desc(self, c):
        if self.pruned:
            w = self._dma(self.v_chan, c, self.v_mem, self.vbuf(c), self.d, self.h, self.v_ts,
                          self.e, self.d, True)
        else:
            w = self._dma(self.v_chan, c, self.v_mem, self.vbuf(c), self.e, 1, self.v_ts,
                          self.e, 0, False)
        return w

    def kl_desc(self, h, c, j):
        base = self.klo_mem + h * self.d // 2
        w = self._dma(self.k_chan, c, base, self.kbuf(j), self.d // 2, 1, self.k_ts,
                      self.d // 2, 0, False)
        return w

    def _mm(self, a_signed, b_signed, out_fmt, a_zp, a, b, c_addr, p, a_stride, b_stride,
            c_stride, m, n, k, mode, group_k, out_signed=0, out_zp=0, skip=0, a_gstride=0,
            acc=0, acc_stride=0, w1=0):
        w = self._hdr(D.OP_MATMUL)
        w[1] = w1
        w[2] = (a_signed | (b_signed << 1) | (out_fmt << 4) | (D.FMT_INT8 << 8)
                | (out_signed << D.AR_OUT_SIGNED) | (a_zp << 16) | (out_zp << 24))
        w[3] = acc_stride << 16
        w[4], w[5], w[6], w[7] = a, b, c_addr, p
        w[8], w[9], w[10] = a_stride, b_stride, c_stride
        w[11] = m | (n << 16)
        w[12] = k
        w[13] = mode | (group_k << 16)
        w[14] = skip | (a_gstride << 16)
        w[15] = acc
        return w

    def a_desc(self, c):
        mode = (1 << _a("MM_GROUPED")) | (1 << _a("MM_C_TRANS"))
        if self.nibble:
            mode |= _a("PLANE_HI") << _lo(_a("MM_A_PLANE"))
        return self._mm(1, 1, D.OUT_INT32, self.k_zp, self.kbuf(c), self.q,
                        self.base["score"] + 4 * c * self.rc, self.rec_qk, self.ks, 0,
                        4 * self.tp, self.n_c(c), self.h, self.h * self.d, mode, self.d,
                        w1=self._w1(False, True) if self.pruned else 0)

    def la_desc(self, h, c, j):
        # The page lists A_ZP 0 and OUT_FMT INT32 only; the reading taken: the
        # low plane is unsigned (A_SIGNED 0), Q is int8 (B_SIGNED 1).
        mode = ((1 << _a("MM_GROUPED")) | (1 << _a("MM_C_TRANS"))
                | (_a("PLANE_LO") << _lo(_a("MM_A_PLANE"))))
        return self._mm(0, 1, D.OUT_INT32, 0, self.kbuf(j), self.q + h * self.d,
                        self.base["lowscore"] + 4 * c * self.rc, self.rec_qk, self.d // 2, 0,
                        4 * self.tp, self.n_c(c), 1, self.d, mode, self.d)

    def pv_desc(self, c, s):
        nc = max(self.nc, 1)
        last = c == nc - 1
        n_c = self.n_c(c) if self.nc else 1
        mode = ((1 << _a("MM_GROUPED")) | (1 << _a("MM_C_TRANS")) | (1 << _a("MM_A_GKMAJOR"))
                | (1 << _a("MM_B_GSTRIDE")))
        acc = acc_stride = 0
        if c > 0:
            mode |= 1 << _a("MM_ACC_C")
            acc, acc_stride = self.base["opart"], 4 * self.d
        if last:
            mode |= 1 << _a("MM_FP_PATH")
            if self.imp_en:
                mode |= 1 << _a("MM_IMP_HEAD")
            out_fmt, out_signed, out_zp = self.out_fmt, self.out_signed, self.out_zp
            c_addr, c_stride = self.o, self.d * self.size
        else:
            out_fmt, out_signed, out_zp = D.OUT_INT32, 0, 0
            c_addr, c_stride = self.base["opart"], 4 * self.d
        # GROUP_SKIP: the heads below 16 (and below H) that are not in S.
        skip = ~s & ((1 << min(self.h, 16)) - 1)
        return self._mm(1, 0, out_fmt, self.v_zp, self.vbuf(c), self.base["pbuf"] + c * self.rc,
                        c_addr, self.rec_pv, self.e, self.tp, c_stride, self.d, self.h,
                        self.h * n_c, mode, n_c, out_signed=out_signed, out_zp=out_zp,
                        skip=skip, a_gstride=self.d, acc=acc, acc_stride=acc_stride)

    def _vec(self, op, a_fmt, rows, cols, a, a_stride, p, scale, mask, init=0, b=0, b_stride=0,
             c_addr=0, c_stride=0, b_mode=0, b_fmt=0, out_fmt=0, klist=0):
        w = self._hdr(D.OP_VEC)
        w[2] = (op | (a_fmt << 8) | (b_fmt << 10) | (out_fmt << 12) | (b_mode << 17)
                | (init << _a("VEC_INIT")) | (klist << _a("VEC_KLIST")))
        w[3] = rows | (cols << 16)
        w[4], w[5], w[6], w[7], w[8], w[9], w[10] = a, a_stride, b, b_stride, c_addr, c_stride, p
        w[11] = scale
        w[13] = mask & 0xFFFF
        return w

    def p1_desc(self, c):
        return self._vec(D.VOP_ATT_P1, D.VF_INT32, self.h, self.n_c(c),
                         self.base["score"] + 4 * c * self.rc, 4 * self.tp, self.base["state"],
                         self.scale, self.km, init=int(c == 0))

    def flag_desc(self):
        return self._vec(D.VOP_ATT_FLAG, 0, self.h, 1, 0, 0, self.base["state"], self.l_thr,
                         self.km)

    def p2u_desc(self):
        return self._vec(D.VOP_ATT_P2, D.VF_INT32, self.h, self.tp_count, self.base["score"],
                         4 * self.tp, self.base["state"], self.scale, self.u,
                         c_addr=self.base["pbuf"], c_stride=self.tp)

    def p2h_desc(self, h):
        # ROWS 1 on row h: row 0 of the operation is head h, so ROW_MASK is 1
        # (the reading taken; the page states ROW_MASK 1 for R1 only).
        return self._vec(D.VOP_ATT_P2, D.VF_INT32, 1, self.tp_count,
                         self.base["score"] + 4 * h * self.tp, 4 * self.tp,
                         self.base["state"] + 8 * h, self.scale, 1,
                         c_addr=self.base["pbuf"] + h * self.tp, c_stride=self.tp)

    def r1_desc(self, h, stride=0):
        # The page lists no row strides for the one-row rerun (unlisted: zero);
        # with ROWS 1 they have no effect, so the ATT_P1 stride 4*TP for A, B
        # and C is accepted too (``alternatives``).
        a = self.base["score"] + 4 * h * self.tp
        return self._vec(D.VOP_ATT_P1, D.VF_INT32, 1, self.tp_count, a, stride,
                         self.base["state"] + 8 * h, self.scale, 1, init=1,
                         b=self.base["lowscore"], b_stride=stride, c_addr=a, c_stride=stride,
                         b_mode=D.VB_TENSOR,
                         b_fmt=D.VF_INT32, out_fmt=D.VF_INT32)

    def imp_desc(self):
        tok = self.kl_tokens
        return self._vec(D.VOP_ATT_IMP, D.VF_INT32, self.h, self.tp_count, self.base["score"],
                         4 * self.tp, self.base["state"], self.scale, self.km,
                         b=self.slot + 8 if tok else 0, klist=int(bool(tok)))

    # ------------------------------------------------------------ sequence
    def _add(self, key, eng, words, rules, optional=False):
        self.subs.append((key, eng, words))
        self.rules[key] = rules
        if optional:
            self.optional.add(key)

    def _build(self):
        nc = self.nc
        kc, vc = self.k_chan, self.v_chan
        if self.tp_count == 0:
            # No kept token: one PV with n_c = 1 over the zero rows; the V
            # fetch of chunk 0 may be issued (it moves nothing).
            self._add(("V", 0), vc, self.v_desc(0), [], optional=True)
            self._add(("PV", 0), ENG_ARRAY, self.pv_desc(0, self.km), [])
            return
        for c in range(nc):
            self._add(("K", c), kc, self.k_desc(c), [] if c < 2 else [("cpl", ("A", c - 2))])
            self._add(("A", c), ENG_ARRAY, self.a_desc(c), [("cpl", ("K", c))])
            self._add(("P1", c), ENG_VECTOR, self.p1_desc(c), [("cpl", ("A", c))])
        last_p1 = ("cpl", ("P1", nc - 1))
        if self.nibble:
            self._add(("FLAG",), ENG_VECTOR, self.flag_desc(), [last_p1])
            p2_rule = [("cpl", ("FLAG",))]
        else:
            p2_rule = [last_p1]
        if self.u:
            self._add(("P2U",), ENG_VECTOR, self.p2u_desc(), p2_rule)
        # With every kept head flagged no main PV consumes V: V(0) and V(1)
        # may already be out before the flags are known, the later chunks of
        # the main stream do not exist (the reading taken).
        for c in range(nc if self.u else min(nc, 2)):
            rule = [("iss", ("K", nc - 1))] if c < 2 else [("cpl", ("PV", c - 2))]
            self._add(("V", c), vc, self.v_desc(c), rule, optional=not self.u)
        if self.u:
            for c in range(nc):
                rule = [("cpl", ("V", c)), ("cpl", ("P2U",))]
                if c > 0:
                    rule.append(("cpl", ("PV", c - 1)))
                self._add(("PV", c), ENG_ARRAY, self.pv_desc(c, self.u), rule)
        # Refetch queue: flagged heads ascending, chunks in order.
        # K buffer of a refetch: the parity of its place in the refetch
        # sequence (the reading taken: with c mod 2 and an odd NC, KL(h', 0)
        # would overwrite the buffer that LA(h, NC-1) may still be reading,
        # since the double-buffer rule runs over the sequence).
        seq = [(h, c) for h in range(self.h) if self.flags >> h & 1 for c in range(nc)]
        self.refetch_seq = seq
        prev_head = None
        for j, (h, c) in enumerate(seq):
            rule = [("cpl", ("A", nc - 1)), ("cpl", ("FLAG",))]
            if j >= 2:
                rule.append(("cpl", ("LA",) + seq[j - 2]))
            if j >= 1:
                rule.append(("iss", ("KL",) + seq[j - 1]))
            self._add(("KL", h, c), kc, self.kl_desc(h, c, j), rule)
            la_rule = [("cpl", ("KL", h, c))]
            if c == 0 and prev_head is not None:
                la_rule.append(("cpl", ("R1", prev_head)))
            self._add(("LA", h, c), ENG_ARRAY, self.la_desc(h, c, j), la_rule)
            if c == nc - 1:
                self._add(("R1", h), ENG_VECTOR, self.r1_desc(h), [("cpl", ("LA", h, c))])
                self.alternatives[("R1", h)] = [self.r1_desc(h, 4 * self.tp)]
                self._add(("P2H", h), ENG_VECTOR, self.p2h_desc(h), [("cpl", ("R1", h))])
                prev_head = h
        if self.flags:
            main_done = [("cpl", ("PV", nc - 1))] if self.u else []
            all_v = [("cpl", ("V", c)) for c in range(nc) if ("V", c) in self.rules]
            p2h = [("cpl", ("P2H", h)) for h in range(self.h) if self.flags >> h & 1]
            for c in range(nc):
                rule = main_done + all_v + ([("cpl", ("PVL", c - 2))] if c >= 2 else [])
                self._add(("VL", c), vc, self.v_desc(c), rule)
                prule = [("cpl", ("VL", c))] + p2h + ([("cpl", ("PVL", c - 1))] if c else [])
                self._add(("PVL", c), ENG_ARRAY, self.pv_desc(c, self.flags), prule)
        if self.imp_en:
            rule = ([("cpl", ("P2U",))] if self.u else []) + [
                ("cpl", ("P2H", h)) for h in range(self.h) if self.flags >> h & 1]
            self._add(("IMP",), ENG_VECTOR, self.imp_desc(), rule)

    # ------------------------------------------------------------ queries
    def flag_reply(self, key):
        """Flags the VECTOR stub returns for an ATT_FLAG: the flagged kept
        heads (ATT_FLAG's ROW_MASK is KM)."""
        return self.flags

    def refetch_info(self, key):
        """``flt_info`` of the REFETCH event of the failing KL ``key``."""
        return (self.klo_mem + key[1] * self.d // 2) & ((1 << D.FLT_INFO_W) - 1)

    def own_mask(self):
        return (1 << self.k_chan) | (1 << self.v_chan) | (1 << ENG_ARRAY) | (1 << ENG_VECTOR)

    def k_buffer_users(self):
        """(fetch key, consumer key, buffer) of every K-buffer fetch."""
        out = []
        for key, _, _ in self.subs:
            if key[0] == "K":
                out.append((key, ("A", key[1]), key[1] % 2))
            elif key[0] == "KL":
                j = self.refetch_seq.index(key[1:])
                out.append((key, ("LA",) + key[1:], j % 2))
        return out

    def v_buffer_users(self):
        out = []
        for key, _, _ in self.subs:
            if key[0] == "V":
                out.append((key, ("PV", key[1]), key[1] % 2))
            elif key[0] == "VL":
                out.append((key, ("PVL", key[1]), key[1] % 2))
        return out


def make_plan(cfg, desc, **kw):
    """The plan of one ATTN: ``ManyPlan`` with MANY, ``AttnPlan`` without."""
    if D.get_field(D.words_of(desc), D.ATTN_FLAGS_WORD, D.ATTN_MANY):
        from attn_many_model import ManyPlan
        return ManyPlan(cfg, desc, **kw)
    return AttnPlan(cfg, desc, **kw)
