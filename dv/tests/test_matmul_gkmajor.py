"""Grouped MATMUL with a K-major grouped A (A_GKMAJOR, A_GSTRIDE), groups of
B a B stride apart (B_GSTRIDE) and skipped groups (GROUP_SKIP), against the
model and an independent NumPy evaluation of the attention sequencer page's
formulas ("Extensions of other units"):

a(m, n*GROUP_K + j) = A[j*A_stride + n*A_GSTRIDE + m],
b(n*GROUP_K + j, n) = B[n*B_stride + j],
acc(m, n) = sum over j of (a - A_ZP) * (b - zb(n)).

Cases: random M (up to several array row tiles), N and GROUP_K, signed and
unsigned operands with zero points, INT32 and INT8 outputs, plain and
C_TRANS placement; each field alone (A_GKMAJOR with B a plain vector,
B_GSTRIDE with a row-major A); GROUP_SKIP alone and with a KL_HEADS head
mask; a keep list (M replaced by COUNT). Kept elements are checked against
NumPy, skipped columns and rows past COUNT against their previous bytes,
and the memory image against the model.
"""

import numpy as np
import pyuvm

from env.nh_att_ext_test import NhAttExtTest, round8
from env.nh_matmul_mode_test import requant_ref, wrap32
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_MM_GKMAJOR = 0x6C4A


@pyuvm.test()
class TestMatmulGkmajor(NhAttExtTest):
    """A_GKMAJOR, B_GSTRIDE and GROUP_SKIP of the grouped MATMUL."""

    SEED = SEED_MM_GKMAJOR
    CYCLE_LIMIT = 500_000

    async def case(self, job, name, m, n, gk, a_gkmajor=True, b_gstride=True, out_fmt="int32",
                   c_trans=False, skip=0, mask=None, count=None):
        rng = self.rng
        a_signed, b_signed = bool(rng.integers(0, 2)), bool(rng.integers(0, 2))
        a = rng.integers(-128, 128, (m, n, gk)) if a_signed else rng.integers(0, 256, (m, n, gk))
        b = rng.integers(-128, 128, (n, gk)) if b_signed else rng.integers(0, 256, (n, gk))
        a_zp = int(rng.integers(-9, 9)) if a_signed else int(rng.integers(0, 9))
        zb = rng.integers(-9, 9, n) if b_signed else rng.integers(0, 9, n)
        if a_gkmajor:
            a_gstride = round8(m) + 8 * int(rng.integers(0, 2))
            a_st = round8(n * a_gstride) + 8 * int(rng.integers(0, 2))
            a_img = np.zeros(a_st * gk, dtype=np.uint8)
            for j in range(gk):
                for g in range(n):
                    off = j * a_st + g * a_gstride
                    a_img[off:off + m] = a[:, g, j] & 0xFF
        else:
            a_gstride = 0
            a_st = round8(n * gk)
            a_img = np.zeros((m, a_st), dtype=np.uint8)
            a_img[:, :n * gk] = a.reshape(m, n * gk) & 0xFF
            a_img = a_img.reshape(-1)
        if b_gstride:
            b_st = round8(gk) + 8 * int(rng.integers(0, 2))
            b_img = np.zeros((n, b_st), dtype=np.uint8)
            b_img[:, :gk] = b & 0xFF
            b_img = b_img.reshape(-1)
        else:
            b_st = 8 * int(rng.integers(0, 4))  # ignored
            b_img = (b.reshape(-1) & 0xFF).astype(np.uint8)
        bias = rng.integers(-3000, 3000, n)
        mult = rng.integers(1 << 28, 1 << 30, n)
        shift = rng.integers(4, 10, n)
        recs = D.param_records(bias, mult, shift, zb)
        size = 4 if out_fmt == "int32" else 1
        c_st = round8((m if c_trans else n) * size) + 8 * int(rng.integers(0, 2))
        c_bytes = c_st * (n if c_trans else m)
        assert len(a_img) <= self.SB - self.SA and c_bytes <= self.SACC - self.SC
        fill = self.fill_random(c_bytes)
        inputs = [(self.SA, a_img.tobytes()), (self.SB, b_img.tobytes()), (self.SP, recs),
                  (self.SC, bytes(fill))]
        hdr = {}
        if mask is not None or count is not None:
            inputs.append((self.slot_addr(1), D.keep_slot(range(count or 0), mask or 0)))
            hdr = dict(kl=1, kl_tokens=count is not None, kl_heads=mask is not None)
        desc = D.matmul(job, self.SA, self.SB, self.SC, self.SP, m, n, n * gk, a_st, b_st, c_st,
                        a_signed=a_signed, b_signed=b_signed, a_zp=a_zp & 0xFF,
                        out_fmt=out_fmt, bias=True, grouped=True, group_k=gk, c_trans=c_trans,
                        a_gkmajor=a_gkmajor, a_gstride=a_gstride, b_gstride=b_gstride,
                        group_skip=skip, **hdr)
        got, _, exp = await self.run_body(job, name, inputs, [desc], [(self.SC, c_bytes)])
        self.sb.expect(exp == D.ST_OK, f"{name}: model status {exp}, the case expects OK")
        acc = np.einsum("mnj,nj->mn", a - a_zp, b - zb[:, None])
        v = wrap32(acc + bias[None, :])
        ref = (v & 0xFFFFFFFF) if out_fmt == "int32" else requant_ref(v, mult, shift, 0,
                                                                      True) & 0xFF
        raw = got[self.SC]
        out = self.elements(raw, m, n, c_st, size, c_trans)
        prev = self.elements(np.frombuffer(bytes(fill), np.uint8), m, n, c_st, size, c_trans)
        rows = m if count is None else count
        cols = [c for c in range(n) if not (c < 16 and (skip >> c & 1 or (
            mask is not None and not mask >> c & 1)))]
        bad = int((out[:rows][:, cols] != ref[:rows][:, cols]).sum())
        self.sb.expect(bad == 0, f"{name}: {bad} results differ from NumPy")
        mod = self.elements(self.model_out[self.SC], m, n, c_st, size, c_trans)
        disagree = int((mod[:rows][:, cols] != ref[:rows][:, cols]).sum())
        self.sb.expect(disagree == 0, f"{name}: the model and NumPy disagree on {disagree} "
                       "elements")
        kept = np.zeros((m, n), dtype=bool)
        kept[:rows, cols] = True
        moved = int((out[~kept] != prev[~kept]).sum())
        self.sb.expect(moved == 0, f"{name}: {moved} elements of skipped columns or rows "
                       "were written")
        self.logger.info(f"{name}: M={m} N={n} GROUP_K={gk} {out_fmt} C_TRANS={int(c_trans)} "
                         f"skip={skip:#x} mask={mask} COUNT={count}: "
                         f"{rows * len(cols)} elements checked")

    async def body(self):
        rng = self.rng
        await self.log_desc()
        job = 0x70
        for i in range(4):
            n = int(rng.integers(1, 5))
            gk = int(rng.integers(1, 12))
            m = int(rng.integers(1, 19))
            await self.case(job, f"random {i}", m, n, gk, out_fmt="int8" if i % 2 else "int32",
                            c_trans=bool(i & 2))
            job += 1
        await self.case(job, "A_GKMAJOR alone", 9, 3, 6, b_gstride=False)
        await self.case(job + 1, "B_GSTRIDE alone", 7, 3, 8, a_gkmajor=False, c_trans=True)
        await self.case(job + 2, "PV shape (M = D, C_TRANS)", 16, 4, 8, c_trans=True)
        await self.case(job + 3, "GROUP_SKIP", 6, 4, 5, skip=0b0101)
        await self.case(job + 4, "GROUP_SKIP with KL_HEADS", 5, 4, 4, skip=0b0001, mask=0b1011,
                        c_trans=True)
        await self.case(job + 5, "keep list", 12, 2, 6, count=7)
