"""Base class of the MATMUL mode-word tests (grouped MATMUL, nibble-plane A,
transposed output): one job per case, checked against the model and
against an independent NumPy evaluation of the descriptor formats."""

import struct

import numpy as np

from env.nh_select_test import NhSelectTest
from model import nh_desc as D

SIZES = {"int8": 1, "int32": 4, "bf16": 2, "fp32": 4}


def round8(x):
    return -(-int(x) // 8) * 8


def signed8(x):
    x = np.asarray(x, dtype=np.int64)
    return np.where(x >= 128, x - 256, x)


def wrap32(x):
    return ((np.asarray(x, dtype=np.int64) + (1 << 31)) % (1 << 32)) - (1 << 31)


def pack_nibbles(x, width):
    """Rows of 4-bit elements [M, K] packed two per byte (element k in byte
    k >> 1, even k in bits 3:0), ``width`` bytes per row."""
    m, k = x.shape
    e = np.zeros((m, 2 * width), dtype=np.uint8)
    e[:, :k] = np.asarray(x, dtype=np.int64) & 15
    return (e[:, 0::2] | (e[:, 1::2] << 4)).astype(np.uint8)


def requant_ref(v, mult, shift, zp, signed):
    """INT8 output of the integer path (Descriptors, jobs and numerics,
    "Numerics"), written out again: q = (v*mult + 2^(s-1)) >> s with
    s = 31 + shift, plus OUT_ZP, saturated."""
    s = 31 + np.asarray(shift, dtype=np.int64)
    p = np.asarray(v, dtype=np.int64) * np.asarray(mult, dtype=np.int64)[None, :]
    q = (p + (np.int64(1) << (s - 1))[None, :]) >> s[None, :]
    lo, hi = (-128, 127) if signed else (0, 255)
    return np.clip(q + zp, lo, hi)


class NhMatmulModeTest(NhSelectTest):
    """``run_case`` runs one MATMUL with a mode word as its own job; DESC
    faults log only, so that a failing case leaves the ring running."""

    SA, SB, SP, SC = 0x0000, 0x1000, 0x1400, 0x1800

    async def log_desc(self):
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)

    def operands(self, m, n, k, grouped, a_plane, a_signed, b_signed):
        """(a values [M, K], A bytes, A stride, B values, B bytes, B stride)."""
        rng = self.rng
        if a_plane == 1:
            a = rng.integers(-8, 8, (m, k))
        elif a_plane == 2:
            a = rng.integers(0, 16, (m, k))
        else:
            a = rng.integers(-128, 128, (m, k)) if a_signed else rng.integers(0, 256, (m, k))
        if a_plane:
            a_st = round8((k + 1) // 2) + 8 * int(rng.integers(0, 2))
            a_img = pack_nibbles(a, a_st)
            # The high plane's operand is 16 times its signed nibble.
            if a_plane == 1:
                a = 16 * np.asarray(a, np.int64)
        else:
            a_st = round8(k) + 8 * int(rng.integers(0, 2))
            a_img = np.zeros((m, a_st), dtype=np.uint8)
            a_img[:, :k] = np.asarray(a, dtype=np.int64) & 0xFF
        if grouped:
            b = rng.integers(-128, 128, k) if b_signed else rng.integers(0, 256, k)
            b_img, b_st = (np.asarray(b, dtype=np.int64) & 0xFF).astype(np.uint8), 0
        else:
            b = rng.integers(-128, 128, (n, k)) if b_signed else rng.integers(0, 256, (n, k))
            b_st = round8(k)
            b_img = np.zeros((n, b_st), dtype=np.uint8)
            b_img[:, :k] = np.asarray(b, dtype=np.int64) & 0xFF
        return np.asarray(a, np.int64), a_img, a_st, np.asarray(b, np.int64), b_img, b_st

    def reference_acc(self, a, b, zb, a_zp, grouped, group_k):
        """INT32 accumulators from the formats: GROUPED sums group n only
        (one einsum per group), else the plain matrix product."""
        m, k = a.shape
        if grouped:
            n = k // group_k
            return np.einsum("mng,ng->mn", (a - a_zp).reshape(m, n, group_k),
                             b.reshape(n, group_k) - zb[:, None])
        return (a - a_zp) @ (b - zb[:, None]).T

    async def run_case(self, job, name, m, n, k, grouped=False, group_k=0, a_plane=0,
                       c_trans=False, out_fmt="int32", count=None, mask=None, a_signed=False,
                       b_signed=True, a_zp=0, b_kmajor=False, operands=None):
        """One case; returns the output matrix [rows, N] read back from
        memory (None for INT8/BF16 is not returned: the decoded values), or
        None when the case does not complete OK."""
        rng, cfg = self.rng, self.cfg
        a, a_img, a_st, b, b_img, b_st = operands or self.operands(
            m, n, k, grouped, a_plane, a_signed, b_signed)
        size = SIZES[out_fmt]
        fp_out = out_fmt in ("fp32", "bf16")
        bias = rng.integers(-3000, 3000, n)
        zb = rng.integers(-128, 128, n) if b_signed else rng.integers(0, 256, n)
        if fp_out:
            scale = (rng.uniform(0.5, 2.0, n) * 2.0 ** -10).astype(np.float32)
            recs = b"".join(struct.pack("<ifBB6x", int(bias[i]), float(scale[i]), 0,
                                        int(zb[i]) & 0xFF) for i in range(n))
            mult = shift = None
        else:
            mult = rng.integers(1 << 28, 1 << 30, n)
            shift = rng.integers(4, 12, n)
            recs = D.param_records(bias, mult, shift, zb)
        if c_trans:
            c_st = round8(m * size) + 8 * int(rng.integers(0, 2))
            c_bytes = n * c_st
        else:
            c_st = round8(n * size) + 8 * int(rng.integers(0, 2))
            c_bytes = m * c_st
        slot = job % 4
        use_slot = count is not None or mask is not None
        fill = self.fill_random(c_bytes)
        body = []
        if use_slot:
            body.append(self.bytes_in(job, 0, D.keep_slot(range(count or 0), mask or 0),
                                      self.slot_addr(slot)))
        body += [self.rows_in(job, 1, a_img, self.SA),
                 self.bytes_in(job, 2, b_img.tobytes(), self.SB),
                 self.bytes_in(job, 3, recs, self.SP),
                 self.bytes_in(job, 0, fill, self.SC),
                 D.fence(job),
                 D.matmul(job, self.SA, self.SB, self.SC, self.SP, m, n, k, a_st,
                          b_st if not grouped else 8 * int(rng.integers(0, 40)), c_st,
                          a_signed=a_signed, b_signed=b_signed, a_zp=a_zp, b_kmajor=b_kmajor,
                          out_fmt=out_fmt, bias=True, grouped=grouped, group_k=group_k,
                          a_plane=a_plane, c_trans=c_trans,
                          **(dict(kl=slot, kl_tokens=count is not None,
                                  kl_heads=mask is not None) if use_slot else {}))]
        out, c_mem = self.spad_out(job, 1, self.SC, c_bytes, fence=True)
        body.append(out)
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, f"{name}: the job halted its ring")
        self.model.run()
        exp = next((r.status for r in self.model.records if r.addr == rec), None)
        self.check_record(rec, job, D.ST_OK)
        self.sb.expect(exp == D.ST_OK, f"{name}: model status {exp}, the case expects OK")
        # Independent expectation of every element, then the kept part.
        rows = m if count is None else count
        acc = self.reference_acc(a, b, np.asarray(zb, np.int64), a_zp, grouped, group_k)
        v = wrap32(acc + bias[None, :])
        raw = np.frombuffer(self.mem.read_bytes(c_mem, c_bytes), np.uint8)
        old = np.frombuffer(bytes(fill), np.uint8)
        got, prev = self.elements(raw, m, n, c_st, size, c_trans), \
            self.elements(old, m, n, c_st, size, c_trans)
        if out_fmt == "int32":
            ref = v.astype(np.int64) & 0xFFFFFFFF
        elif out_fmt == "int8":
            ref = requant_ref(v, mult, shift, 0, True) & 0xFF
        elif out_fmt == "fp32":
            ref = (v.astype(np.float32) * scale[None, :]).astype(np.float32).view(np.uint32)
        else:
            ref = None  # BF16: the memory image against the model only
        cols = [c for c in range(n) if not (grouped and mask is not None and c < 16
                                            and not mask >> c & 1)]
        bad = 0 if ref is None else int((got[:rows][:, cols] != ref[:rows][:, cols]).sum())
        self.sb.expect(bad == 0, f"{name}: {bad} {out_fmt.upper()} results differ from NumPy")
        # The model's scratchpad after the job holds the same values: the
        # two expectations agree (a failure here is a defect of the test or
        # of the model, not of the design).
        mod = self.elements(np.frombuffer(self.model.spad_read(self.SC, c_bytes), np.uint8), m, n,
                            c_st, size, c_trans)
        disagree = 0 if ref is None else int((mod[:rows][:, cols] != ref[:rows][:, cols]).sum())
        self.sb.expect(disagree == 0, f"{name}: the model and NumPy disagree on {disagree} "
                       "elements")
        # Rows at and above COUNT and the columns of pruned heads keep the fill.
        kept = np.zeros((m, n), dtype=bool)
        kept[:rows, cols] = True
        moved = int((got[~kept] != prev[~kept]).sum())
        self.sb.expect(moved == 0, f"{name}: {moved} elements outside the kept rows and "
                       "columns were written")
        self.logger.info(f"{name}: M={m} N={n} K={k} GROUP_K={group_k} A_PLANE={a_plane} "
                         f"C_TRANS={int(c_trans)} {out_fmt} COUNT={count} mask={mask}: "
                         f"{rows * len(cols)} elements checked")
        self.check_all(f"memory after {name}")
        return got

    def rows_in(self, job, chan, img, spad):
        """DMA of a 2-D byte image (rows of its width, dense in memory and in
        the scratchpad) from fresh memory to ``spad``: one row per image row,
        so that an operand of more than 65,535 bytes fits ROW_BYTES."""
        rows, width = img.shape
        src = self.builder.put(img.tobytes(), offset=8 * int(self.rng.integers(0, 8)))
        return D.dma(job, chan, "rd", src, spad, width, rows=rows, mem_rs=width, spad_rs=width)

    @staticmethod
    def elements(raw, m, n, c_st, size, c_trans):
        """Output elements [M, N] (unsigned, of ``size`` bytes) of a C region
        of plain rows or, with C_TRANS, of one row per output column."""
        dt = {1: "<u1", 2: "<u2", 4: "<u4"}[size]
        lines = n if c_trans else m
        per = m if c_trans else n
        mat = raw[:lines * c_st].reshape(lines, c_st)[:, :per * size].copy().view(dt)
        mat = mat.astype(np.int64)
        return mat.T if c_trans else mat
