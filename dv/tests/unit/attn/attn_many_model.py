"""Independent model of the MANY (prefill) expansion of the attention
sequencer, written from the attention sequencer page (section "Many
queries (prefill)": query rows and positions, blocks, pairs, the MANY work
area, "Sub-commands of MANY", the issue rules, "Progressive precision per
row" for NIBBLE and IMP(j) and TS for IMP_EN) and the VEC fields of "VEC
sub-operations".

``ManyPlan`` has the interface of ``AttnPlan`` (expected sub-commands with
their sixteen words, optional keys, accepted alternatives, order rules,
record words); its keys are:

* ``("K", c)``, ``("V", c)``: fetch chunk ``c`` of the resident keys and
  values;
* ``("QK", j)``, ``("PV", j)``, ``("IMP", j)``: the QK^T, PV and ATT_IMP of
  pair ``j``;
* ``("P1", j, g)``, ``("FLAG", j, g)``, ``("P2", j, g)``: the passes of row
  group ``g`` of pair ``j``;
* ``("KL", j, c)``: low-plane chunk ``c`` of pair ``j``; ``("LA", j, r)``,
  ``("R1", j, r)``, ``("P2R", j, r)``, ``("PVR", j, r)``: the refetch of
  flagged row ``r`` of pair ``j``;
* ``("TS",)``: the final token stream.

Order rules are ``(event, key)`` pairs as in ``AttnPlan`` with one more
event: ``("flag", key)``, the ``att_flag_valid`` pulse of that ATT_FLAG.
Where the page leaves a field open, the reading taken is a comment here and
a line in the unit bench page of the test plan.
"""

from attn_seq_model import AttnPlan, ENG_ARRAY, ENG_VECTOR, DMA_MAX_LEN, _a, _lo, _up
from model import nh_desc as D

WORK_ALIGN = 64


def _ceil(a, b):
    return (a + b - 1) // b


class ManyPlan(AttnPlan):
    """Expected expansion of one MANY ATTN command (see the module text).

    ``flags``: the flags the vector unit returns, ``{j: F_j}`` (bit ``r``:
    row ``r`` of pair ``j``), or an int used for every pair; bits of rows a
    pair does not have are dropped, and without NIBBLE no row is flagged.
    """

    def __init__(self, cfg, desc, slot_count=0, slot_mask=0xFFFF, param=bytes(16), flags=0,
                 kl_base=0, kl_shift=6):
        self.pair_flags_in = flags
        super().__init__(cfg, desc, slot_count=slot_count, slot_mask=slot_mask, param=param,
                         flags=0, kl_base=kl_base, kl_shift=kl_shift)

    # ------------------------------------------------------------ terms
    def _many_terms(self):
        w, g = self.w, D.get_field
        self.many = True
        self.causal = g(w, D.ATTN_FLAGS_WORD, D.ATTN_CAUSAL)
        self.nq = g(w, D.ATTN_QRY_WORD, D.ATTN_NQ)
        self.q_pos0 = g(w, D.ATTN_QRY_WORD, D.ATTN_Q_POS0)
        self.o_stride = w[D.ATTN_O_STRIDE_WORD]
        cfg = self.cfg
        self.qb = cfg.array_rows
        vr = 1
        while vr * 2 <= min(cfg.array_rows, cfg.max_heads):
            vr *= 2
        self.vr = vr
        self.qs = self.h * self.d
        heads = [h for h in range(self.h) if self.km >> h & 1]
        self.heads = heads
        self.pairs = []
        q0 = 0
        b = 0
        n_prev = 0
        while q0 < self.nq:
            qbb = min(self.qb, self.nq - q0)
            qp = self.q_pos0 + q0
            n_b = min(self.tp_count, qp + qbb) if self.causal else self.tp_count
            for i, h in enumerate(heads):
                j = len(self.pairs)
                groups = []
                r0 = 0
                gi = 0
                while r0 < qbb:
                    groups.append((gi, r0, min(self.vr, qbb - r0)))
                    r0 += self.vr
                    gi += 1
                fl = self._pair_flags(j) & ((1 << qbb) - 1) if self.nibble else 0
                self.pairs.append(dict(j=j, b=b, h=h, s=j % 2, q0=q0, qb=qbb, qp=qp, n_b=n_b,
                                       nk=_ceil(n_b, self.rc), groups=groups, flags=fl,
                                       init_from=n_prev if i == 0 else n_b))
            n_prev = n_b
            q0 += qbb
            b += 1
        self.n_max = n_prev
        self.nf = _ceil(self.n_max, self.rc) if heads else 0

    def _pair_flags(self, j):
        f = self.pair_flags_in
        if isinstance(f, dict):
            return int(f.get(j, 0))
        return int(f)

    # ------------------------------------------------------------ work area
    def _regions(self):
        self._many_terms()
        rc, tp, qb = self.rc, self.tp, self.qb
        nc = max(self.nc, 1)
        rec = 16 * qb + 16 * self.d + (16 * self.h if self.nibble else 0)
        sizes = [("kreg", nc * rc * self.ks), ("vreg", nc * rc * self.e),
                 ("score", 2 * 4 * qb * tp), ("state", 2 * 8 * qb), ("pslot", 2 * qb * tp),
                 ("records", rec), ("delta", 4 * tp if self.imp_en else 0),
                 ("lowplane", nc * rc * self.dk if self.nibble else 0),
                 ("lowscore", 4 * tp if self.nibble else 0)]
        base = self.work
        self.base = {}
        end = base
        for name, size in sizes:
            self.base[name] = base
            if size:
                end = base + size
                base = _up(end, WORK_ALIGN)
        self.work_end = end
        self.rec_qk = self.base["records"]
        self.rec_pv = self.rec_qk + 16 * qb
        self.rec_pvd = self.rec_pv + 16 * self.d

    def record_words(self):
        """QK^T records (QB: zero point Q_ZP), MANY PV records (D: OUT_SCALE,
        zero point V_ZP), with NIBBLE the decode PV records (H)."""
        out = {}
        for n in range(self.qb):
            a = self.rec_qk + 16 * n
            out[a // 8] = 0
            out[a // 8 + 1] = self.q_zp << 8
        for n in range(self.d):
            a = self.rec_pv + 16 * n
            out[a // 8] = self.out_scale << 32
            out[a // 8 + 1] = self.v_zp << 8
        if self.nibble:
            for n in range(self.h):
                a = self.rec_pvd + 16 * n
                out[a // 8] = self.out_scale << 32
                out[a // 8 + 1] = 0
        return out

    def score(self, s, r=0):
        return self.base["score"] + s * 4 * self.qb * self.tp + r * 4 * self.tp

    def state(self, s, r=0):
        return self.base["state"] + s * 8 * self.qb + 8 * r

    def pslot(self, s, r=0):
        return self.base["pslot"] + s * self.qb * self.tp + r * self.tp

    # ------------------------------------------------------- descriptors
    def _mdma(self, chan, first, rows_dense, mem, spad, row_bytes, planes, mem_rs, spad_rs,
              plane_stride, heads, num):
        w = self._hdr(D.OP_DMA)
        tok = self.kl_tokens
        w[1] = self._w1(tok, heads)
        w[2] = chan | (D.DIR_RD << _lo(D.DMA_DIR)) | (DMA_MAX_LEN << _lo(D.DMA_MAX_LEN))
        if tok:
            w[2] |= (1 << D.DMA_GATHER) | (1 << _a("DMA_WINDOW"))
            w[14] = first | (num << 16)
            rows = self.t
        else:
            mem += first * mem_rs
            rows = rows_dense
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

    def fetch_n(self, c):
        return min(self.rc, self.n_max - c * self.rc)

    def k_chan_of(self, c):
        return self.k_chan if c % 2 == 0 else self.v_chan

    def v_chan_of(self, c):
        return self.v_chan if c % 2 == 0 else self.k_chan

    def mk_desc(self, c, num):
        spad = self.base["kreg"] + c * self.rc * self.ks
        if self.pruned:
            return self._mdma(self.k_chan_of(c), c * self.rc, self.fetch_n(c), self.k_mem, spad,
                              self.dk, self.h, self.k_ts, self.ks, self.dk, True, num)
        return self._mdma(self.k_chan_of(c), c * self.rc, self.fetch_n(c), self.k_mem, spad,
                          self.ek, 1, self.k_ts, self.ks, 0, False, num)

    def mv_desc(self, c, num):
        spad = self.base["vreg"] + c * self.rc * self.e
        if self.pruned:
            return self._mdma(self.v_chan_of(c), c * self.rc, self.fetch_n(c), self.v_mem, spad,
                              self.d, self.h, self.v_ts, self.e, self.d, True, num)
        return self._mdma(self.v_chan_of(c), c * self.rc, self.fetch_n(c), self.v_mem, spad,
                          self.e, 1, self.v_ts, self.e, 0, False, num)

    def kl_many_desc(self, pr, c):
        n_c = min(self.rc, pr["n_b"] - c * self.rc)
        half = self.d // 2
        return self._mdma(self.k_chan, c * self.rc, n_c, self.klo_mem + pr["h"] * half,
                          self.base["lowplane"] + c * self.rc * half, half, 1, self.k_ts, half,
                          0, False, n_c)

    def qk_desc(self, pr):
        mode = 1 << _a("MM_C_TRANS")
        if self.nibble:
            mode |= _a("PLANE_HI") << _lo(_a("MM_A_PLANE"))
        return self._mm(1, 1, D.OUT_INT32, self.k_zp, self.base["kreg"] + pr["h"] * self.dk,
                        self.q + pr["q0"] * self.qs + pr["h"] * self.d, self.score(pr["s"]),
                        self.rec_qk, self.ks, self.qs, 4 * self.tp, pr["n_b"], pr["qb"], self.d,
                        mode, 0)

    def mpv_desc(self, pr):
        mode = 1 << _a("MM_FP_PATH")
        hidx = 0
        if self.imp_en:
            mode |= 1 << _a("MM_IMP_HEAD")
            hidx = pr["h"]
        w = self._mm(0, 1, self.out_fmt, 0, self.pslot(pr["s"]),
                     self.base["vreg"] + pr["h"] * self.d,
                     self.o + pr["q0"] * self.o_stride + pr["h"] * self.d * self.size,
                     self.rec_pv, self.tp, self.e, self.o_stride, pr["qb"], self.d, pr["n_b"],
                     mode, 0, out_signed=self.out_signed, out_zp=self.out_zp, skip=hidx)
        w[2] |= 1 << D.AR_B_KMAJOR
        return w

    def mla_desc(self, pr, r):
        mode = ((1 << _a("MM_GROUPED")) | (1 << _a("MM_C_TRANS"))
                | (_a("PLANE_LO") << _lo(_a("MM_A_PLANE"))))
        return self._mm(0, 1, D.OUT_INT32, 0, self.base["lowplane"],
                        self.q + (pr["q0"] + r) * self.qs + pr["h"] * self.d,
                        self.base["lowscore"], self.rec_qk, self.d // 2, 0, 4 * self.tp,
                        pr["n_b"], 1, self.d, mode, self.d)

    def pvr_desc(self, pr, r):
        h = pr["h"]
        mode = ((1 << _a("MM_GROUPED")) | (1 << _a("MM_C_TRANS")) | (1 << _a("MM_A_GKMAJOR"))
                | (1 << _a("MM_B_GSTRIDE")) | (1 << _a("MM_FP_PATH")))
        if self.imp_en:
            mode |= 1 << _a("MM_IMP_HEAD")
        return self._mm(1, 0, self.out_fmt, self.v_zp, self.base["vreg"], self.pslot(pr["s"], r),
                        self.o + (pr["q0"] + r) * self.o_stride, self.rec_pvd, self.e, 0,
                        self.d * self.size, self.d, h + 1, (h + 1) * pr["n_b"], mode, pr["n_b"],
                        out_signed=self.out_signed, out_zp=self.out_zp,
                        skip=((1 << h) - 1) & 0xFFFF, a_gstride=self.d)

    def _mvec(self, op, rows, cols, a, a_stride, p, scale, mask, a_fmt=D.VF_INT32, init=0, b=0,
              b_stride=0, c=0, c_stride=0, b_mode=0, b_fmt=0, out_fmt=0, klist=0, many=0,
              causal=0, qpos=0, delta=0, stream=0, frm=0, dbuf=0):
        w = self._hdr(D.OP_VEC)
        w[2] = (op | (a_fmt << 8) | (b_fmt << 10) | (out_fmt << 12) | (b_mode << 17)
                | (init << _a("VEC_INIT")) | (klist << _a("VEC_KLIST")))
        w[3] = rows | (cols << 16)
        w[4], w[5], w[6], w[7], w[8], w[9], w[10] = a, a_stride, b, b_stride, c, c_stride, p
        w[11] = scale
        w[12] = qpos if causal else 0
        w[13] = mask & (0xFFFFFFFF if many else 0xFFFF)
        w[14] = (many | (causal << _a("VEC_CAUSAL")) | (delta << _a("VEC_DELTA"))
                 | (stream << _a("VEC_STREAM")) | (frm << 16))
        w[15] = dbuf
        return w

    def _cz(self, qpos):
        """MANY, CAUSAL and QPOS of an operation whose only MANY field is the
        causal mask (``many`` set with CAUSAL only)."""
        return dict(many=int(bool(self.causal)), causal=int(bool(self.causal)), qpos=qpos)

    def p1m_desc(self, pr, g):
        _, r0, vr = pr["groups"][g]
        s = pr["s"]
        return self._mvec(D.VOP_ATT_P1, vr, pr["n_b"], self.score(s, r0), 4 * self.tp,
                          self.state(s, r0), self.scale, (1 << vr) - 1, init=1,
                          **self._cz(pr["qp"] + r0))

    def flagm_desc(self, pr, g):
        _, r0, vr = pr["groups"][g]
        return self._mvec(D.VOP_ATT_FLAG, vr, 1, 0, 0, self.state(pr["s"], r0), self.l_thr,
                          (1 << vr) - 1, a_fmt=0)

    def p2m_desc(self, pr, g, many_always=False):
        _, r0, vr = pr["groups"][g]
        s = pr["s"]
        fl = (pr["flags"] >> r0) & ((1 << vr) - 1)
        kw = self._cz(pr["qp"] + r0)
        # MANY with a flagged row of the group (so that the flagged rows get
        # pq = 0); ``many_always``: with a flagged row anywhere in the pair.
        if fl or (many_always and pr["flags"]):
            kw["many"] = 1
        return self._mvec(D.VOP_ATT_P2, vr, pr["n_b"], self.score(s, r0), 4 * self.tp,
                          self.state(s, r0), self.scale, ((1 << vr) - 1) & ~fl,
                          c=self.pslot(s, r0), c_stride=self.tp, **kw)

    def r1m_desc(self, pr, r, stride=0, many=None):
        s = pr["s"]
        a = self.score(s, r)
        kw = self._cz(pr["qp"] + r)
        if many is not None:
            kw["many"] = many
        return self._mvec(D.VOP_ATT_P1, 1, pr["n_b"], a, stride, self.state(s, r), self.scale, 1,
                          init=1, b=self.base["lowscore"], b_stride=stride, c=a, c_stride=stride,
                          b_mode=D.VB_TENSOR, b_fmt=D.VF_INT32, out_fmt=D.VF_INT32, **kw)

    def p2r_desc(self, pr, r, strides=True, many=None):
        s = pr["s"]
        kw = self._cz(pr["qp"] + r)
        if many is not None:
            kw["many"] = many
        return self._mvec(D.VOP_ATT_P2, 1, pr["n_b"], self.score(s, r),
                          4 * self.tp if strides else 0, self.state(s, r), self.scale, 1,
                          c=self.pslot(s, r), c_stride=self.tp if strides else 0, **kw)

    def impm_desc(self, pr, mask):
        s = pr["s"]
        return self._mvec(D.VOP_ATT_IMP, pr["qb"], pr["n_b"], self.score(s), 4 * self.tp,
                          self.state(s), self.scale, mask, many=1, causal=int(bool(self.causal)),
                          qpos=pr["qp"], delta=1, frm=pr["init_from"], dbuf=self.base["delta"])

    def ts_desc(self, a_stride=0, valid=None):
        tok = self.kl_tokens
        return self._mvec(D.VOP_ATT_IMP, 1, self.tp_count, self.base["delta"], a_stride, 0, 0, 1,
                          b=self.slot + 8 if tok else 0, klist=int(bool(tok)), many=1, stream=1,
                          frm=self.n_max if valid is None else valid)

    # ------------------------------------------------------------ sequence
    def _build(self):
        self.refetch_rows = []  # (j, r) in the queue's order
        # No kept head: no pair, "nothing is fetched or written"; whether
        # the records (written before the first sub-command) are written the
        # page leaves open: all or none accepted. With IMP_EN the reading
        # taken: TS still runs, with VALID = 0 (no IMP wrote the delta
        # buffer), so that every kept token gets its one +0 update of the
        # command ("Numerics of MANY"; the reference model does the same).
        self.records_optional = not self.pairs
        if not self.pairs:
            if self.imp_en:
                self._add(("TS",), ENG_VECTOR, self.ts_desc(valid=0), [])
                self.alternatives[("TS",)] = [self.ts_desc(a_stride=4 * self.tp, valid=0)]
            return
        kc = self.k_chan
        nf = self.nf
        last_num = {}
        for c in range(nf):
            rule = [("iss", ("K", c - 1))] if c else []
            self._add(("K", c), self.k_chan_of(c), self.mk_desc(c, self.rc), rule)
            last_num[c] = self.fetch_n(c)
        for c in range(nf):
            rule = [("iss", ("K", nf - 1))] + ([("iss", ("V", c - 1))] if c else [])
            self._add(("V", c), self.v_chan_of(c), self.mv_desc(c, self.rc), rule)
        if self.kl_tokens:
            # The page gives K(c) and V(c) the gather window of decode's K(c)
            # (NUM = RC); NUM = n_c of the fetch chunk (the positions below
            # n_max) is accepted as well: with CAUSAL the last chunk's
            # positions at or past n_max are never read.
            for c in range(nf):
                if last_num[c] != self.rc:
                    self.alternatives[("K", c)] = [self.mk_desc(c, last_num[c])]
                    self.alternatives[("V", c)] = [self.mv_desc(c, last_num[c])]
        prev = {}
        for pr in self.pairs:
            self._pair(pr, prev)
        ts_pre = [("cpl", ("IMP", len(self.pairs) - 1))]
        if self.imp_en:
            self._add(("TS",), ENG_VECTOR, self.ts_desc(), ts_pre)
            # A one-row operation: its A stride has no effect; the page lists
            # none (zero), and the pass stride 4*TP is accepted as well.
            self.alternatives[("TS",)] = [self.ts_desc(a_stride=4 * self.tp)]

    def _stream(self, prev, name, key):
        """In-order rule of one sub-command stream: the previous one of the
        stream issued first (each stream is walked by a counter)."""
        rule = [("iss", prev[name])] if name in prev else []
        prev[name] = key
        return rule

    def done_keys(self, j):
        """The sub-commands that make pair ``j`` done (slot rule)."""
        pr = self.pairs[j]
        keys = [("PV", j)] + ([("IMP", j)] if self.imp_en else [])
        if pr["flags"]:
            keys += [("KL", j, c) for c in range(pr["nk"])]
            for r in range(pr["qb"]):
                if pr["flags"] >> r & 1:
                    keys += [(n, j, r) for n in ("LA", "R1", "P2R", "PVR")]
        return keys

    def _pair(self, pr, prev):
        j, s = pr["j"], pr["s"]
        one_head = len(self.heads) == 1
        rule = [("cpl", ("K", c)) for c in range(pr["nk"])] + self._stream(prev, "QK", ("QK", j))
        if j >= 2:
            rule += [("cpl", k) for k in self.done_keys(j - 2)]
        self._add(("QK", j), ENG_ARRAY, self.qk_desc(pr), rule)
        p2_keys = []
        for g, r0, vr in pr["groups"]:
            self._add(("P1", j, g), ENG_VECTOR, self.p1m_desc(pr, g),
                      [("cpl", ("QK", j))] + self._stream(prev, "P1", ("P1", j, g)))
            if self.nibble:
                self._add(("FLAG", j, g), ENG_VECTOR, self.flagm_desc(pr, g),
                          [("cpl", ("P1", j, g))] + self._stream(prev, "FLAG", ("FLAG", j, g)))
                pre = ("cpl", ("FLAG", j, g))
            else:
                pre = ("cpl", ("P1", j, g))
            self._add(("P2", j, g), ENG_VECTOR, self.p2m_desc(pr, g),
                      [pre] + self._stream(prev, "P2", ("P2", j, g)))
            fl = (pr["flags"] >> r0) & ((1 << vr) - 1)
            if not fl and pr["flags"]:
                self.alternatives[("P2", j, g)] = [self.p2m_desc(pr, g, many_always=True)]
            p2_keys.append(("P2", j, g))
        rule = [("cpl", k) for k in p2_keys] + [("cpl", ("V", c)) for c in range(pr["nk"])]
        rule += self._stream(prev, "PV", ("PV", j))
        if one_head and j >= 1:
            pp = self.pairs[j - 1]
            rule += [("iss", ("PVR", j - 1, r)) for r in range(pp["qb"]) if pp["flags"] >> r & 1]
        self._add(("PV", j), ENG_ARRAY, self.mpv_desc(pr), rule)
        if pr["flags"]:
            self._refetch(pr, prev)
        if self.imp_en:
            rule = [("cpl", k) for k in p2_keys]
            rule += [("cpl", ("R1", j, r)) for r in range(pr["qb"]) if pr["flags"] >> r & 1]
            if j:
                rule.append(("cpl", ("IMP", j - 1)))
            rule += self._stream(prev, "IMP", ("IMP", j))
            # ROW_MASK of the ROWS = QB_b rows: every row takes part (the page
            # lists no ROW_MASK for IMP(j); rows at or above 16 always take
            # part, so the 16-bit mask of the rows is accepted as well).
            full = (1 << pr["qb"]) - 1
            self._add(("IMP", j), ENG_VECTOR, self.impm_desc(pr, full), rule)
            if pr["qb"] > 16:
                self.alternatives[("IMP", j)] = [self.impm_desc(pr, 0xFFFF)]

    def _refetch(self, pr, prev):
        j = pr["j"]
        flag_keys = [("FLAG", j, g) for g, _, _ in pr["groups"]]
        prev_pair = prev.get("flagged pair")
        for c in range(pr["nk"]):
            rule = [("flag", k) for k in flag_keys]
            if prev_pair is not None:
                pp = self.pairs[prev_pair]
                rule += [("cpl", ("LA", prev_pair, r)) for r in range(pp["qb"])
                         if pp["flags"] >> r & 1]
            rule += self._stream(prev, "KL", ("KL", j, c))
            self._add(("KL", j, c), self.k_chan, self.kl_many_desc(pr, c), rule)
        prev["flagged pair"] = j
        for r in range(pr["qb"]):
            if not pr["flags"] >> r & 1:
                continue
            rule = [("cpl", ("KL", j, c)) for c in range(pr["nk"])]
            if "R1" in prev:
                rule.append(("cpl", prev["R1"]))
            rule += self._stream(prev, "LA", ("LA", j, r))
            self._add(("LA", j, r), ENG_ARRAY, self.mla_desc(pr, r), rule)
            self._add(("R1", j, r), ENG_VECTOR, self.r1m_desc(pr, r),
                      [("cpl", ("LA", j, r))] + self._stream(prev, "R1", ("R1", j, r)))
            # One-row operations: the row strides have no effect (zero and
            # the pass strides are accepted); without CAUSAL the MANY bit
            # set alone is accepted too (the page lists MANY for R1 and
            # P2R; it sets MANY only on an operation that uses a MANY field).
            alts = [self.r1m_desc(pr, r, stride=4 * self.tp)]
            if not self.causal:
                alts += [self.r1m_desc(pr, r, many=1),
                         self.r1m_desc(pr, r, stride=4 * self.tp, many=1)]
            self.alternatives[("R1", j, r)] = alts
            self._add(("P2R", j, r), ENG_VECTOR, self.p2r_desc(pr, r),
                      [("cpl", ("R1", j, r)), ("cpl", ("PV", j))]
                      + self._stream(prev, "P2R", ("P2R", j, r)))
            alts = [self.p2r_desc(pr, r, strides=False)]
            if not self.causal:
                alts += [self.p2r_desc(pr, r, many=1), self.p2r_desc(pr, r, False, many=1)]
            self.alternatives[("P2R", j, r)] = alts
            self._add(("PVR", j, r), ENG_ARRAY, self.pvr_desc(pr, r),
                      [("cpl", ("P2R", j, r))] + self._stream(prev, "PVR", ("PVR", j, r)))
            self.refetch_rows.append((j, r))

    # ------------------------------------------------------------ queries
    def flag_reply(self, key):
        """Flags the VECTOR stub returns for the ATT_FLAG ``key``: bit
        ``r - r0`` of the group's rows."""
        if key[0] != "FLAG" or len(key) != 3:
            return 0
        pr = self.pairs[key[1]]
        _, r0, vr = pr["groups"][key[2]]
        return (pr["flags"] >> r0) & ((1 << vr) - 1)

    def refetch_info(self, key):
        return (self.klo_mem + self.pairs[key[1]]["h"] * self.d // 2) & (
            (1 << D.FLT_INFO_W) - 1)

    def k_buffer_users(self):
        return []  # no K buffer is reused in MANY

    def v_buffer_users(self):
        return []
