"""FP8 MATMUL modes: keep list, head masks and the transposed store.

Descriptors, jobs and numerics, "FP8 inputs", Modes: every mode of a BF16
command runs with FP8 inputs, among them the keep list (KL_TOKENS: the
output rows are the slot's COUNT), HM_N (the output columns of pruned heads
neither computed nor written), HM_K (the terms of pruned heads' K ranges
left out; HEAD_K counts elements) and C_TRANS (element (m, n) at ``C +
n*C_stride + m*size``). Each case writes a keep-list slot by DMA, loads A
and B (finite FP8 codes with a few special codes in some cases), the
records (FP32 bias and scale) and a random fill of the output region, runs
one MATMUL and copies the output region back. Every case's record must be
OK and its memory image match the model bit for bit; the bytes that must
not be written (rows at or past COUNT, columns of pruned heads) must keep
the fill; FP32 results of finite operands must lie within the bound of the
even/odd order around float64 NumPy on the kept terms (operands decoded by
ml_dtypes), and BF16 results within that bound plus the BF16 rounding.
"""

import numpy as np
import pyuvm

from env.nh_fp8_array_case import fp8_f64, fp8_finite_codes, sprinkle_specials
from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_FP8_MODES = 0xF83D
U = 2.0**-24
FMTS = {"e4m3": D.FMT_FP8E4M3, "e5m2": D.FMT_FP8E5M2}


def align8(value):
    return -(-int(value) // 8) * 8


@pyuvm.test()
class TestFp8Modes(NhSelectTest):
    """Keep list, HM_N, HM_K and C_TRANS with FP8 inputs."""

    SEED = SEED_FP8_MODES
    CYCLE_LIMIT = 900_000
    INIT_LIMIT = 40_000

    async def run_case(self, job, name, fmt, m, n, k, count=None, mask=None, hm_n=False,
                       hm_k=False, out_fmt="fp32", c_trans=False, specials=0):
        rng, cfg = self.rng, self.cfg
        in_fmt = FMTS[fmt]
        a = fp8_finite_codes(rng, (m, k), fmt, spread=3)
        b = fp8_finite_codes(rng, (k, n), fmt, spread=3)
        if specials:
            a = sprinkle_specials(rng, a, fmt, specials)
        bias = (rng.normal(size=n) * 2).astype(np.float32)
        scale = np.exp2(rng.integers(-2, 3, size=n)).astype(np.float32)
        recs = bytearray(16 * n)
        for ch in range(n):
            recs[16 * ch:16 * ch + 4] = bias[ch].tobytes()
            recs[16 * ch + 4:16 * ch + 8] = scale[ch].tobytes()
        a_st = align8(k)
        b_st = align8(k)
        size = {"fp32": 4, "bf16": 2}[out_fmt]
        rows_out, width = (n, m * size) if c_trans else (m, n * size)
        c_st = align8(width)
        sa = 0
        sb = align8(sa + m * a_st + 56) // 64 * 64
        sp = align8(sb + n * b_st + 56) // 64 * 64
        sc = align8(sp + 16 * n + 56) // 64 * 64
        if sc + rows_out * c_st > self.data_top:
            raise ValueError(f"{name}: the operands do not fit below the keep-list slots")
        head_n = cfg.array_cols if hm_n else 0
        head_k = 8 if hm_k else 0
        slot = job % 4
        fill = self.fill_random(rows_out * c_st)
        kl = count is not None or mask is not None
        body = [self.bytes_in(job, 0, D.keep_slot(range(count or 0), mask or 0),
                              self.slot_addr(slot)),
                self.bytes_in(job, 1, np.pad(a, ((0, 0), (0, a_st - k))).tobytes(), sa),
                self.bytes_in(job, 2, np.pad(b.T, ((0, 0), (0, b_st - k))).tobytes(), sb),
                self.bytes_in(job, 3, bytes(recs), sp),
                self.bytes_in(job, 0, fill, sc),
                D.fence(job),
                D.matmul(job, sa, sb, sc, sp, m, n, k, a_st, b_st, c_st, a_signed=False,
                         b_signed=False, in_fmt=in_fmt, out_fmt=out_fmt, bias=True,
                         kl=slot if kl else None, kl_tokens=count is not None,
                         kl_heads=mask is not None, hm_n=hm_n, hm_k=hm_k, head_n=head_n,
                         head_k=head_k, c_trans=c_trans)]
        out, c_mem = self.spad_out(job, 1, sc, rows_out * c_st, fence=True)
        body.append(out)
        what = f"{name} ({fmt}, M={m} N={n} K={k} COUNT={count} mask={mask})"
        self.logger.info(f"job {job:#x}: {what}")
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: the job halted its ring")
        self.model.run()
        self.check_record(rec, job, D.ST_OK)
        self.check_all(f"memory after {what}")

        raw = np.frombuffer(self.mem.read_bytes(c_mem, rows_out * c_st),
                            np.uint8).reshape(rows_out, c_st)
        got_raw = raw[:, :width].copy()
        fill2 = fill.reshape(rows_out, c_st)[:, :width]
        if c_trans:
            got_raw = got_raw.reshape(n, m, size).transpose(1, 0, 2).reshape(m, n * size)
            fill2 = fill2.reshape(n, m, size).transpose(1, 0, 2).reshape(m, n * size)
        rows = m if count is None else count
        cols = [c for c in range(n) if not hm_n or mask >> (c // head_n) & 1]
        written = np.zeros((m, n), bool)
        written[:rows, cols] = True
        cells = got_raw.reshape(m, n, size)
        kept_fill = (cells == fill2.reshape(m, n, size)).all(axis=2)
        changed = int((~kept_fill & ~written).sum())
        self.sb.expect(changed == 0, f"{what}: {changed} results that must not be written "
                       "changed")
        # Independent float64 check of the written results of finite terms.
        fa, fb = fp8_f64(a, fmt), fp8_f64(b, fmt)
        if hm_k:
            keep_k = np.array([mask >> (kk // head_k) & 1 for kk in range(k)], bool)
            fa = np.where(keep_k[None, :], fa, 0.0)  # a special code there is not read
        with np.errstate(invalid="ignore", over="ignore"):
            acc = fa @ fb
            terms = np.abs(fa) @ np.abs(fb)
        b64 = bias.astype(np.float64)[None, :]
        s64 = scale.astype(np.float64)[None, :]
        ref = (acc + b64) * s64
        nterm = (k + 1) // 2 + 1
        bound = ((nterm * U / (1 - nterm * U)) * terms + U * (terms + np.abs(b64))) * s64
        bound = bound + U * np.abs(ref) + 2.0**-120
        with np.errstate(invalid="ignore", over="ignore"):
            # Unwritten cells hold fill bytes, which may decode as NaN.
            if out_fmt == "fp32":
                vals = cells.reshape(m, n * 4).copy().view("<f4").astype(np.float64)
            else:
                vals = (cells.reshape(m, n * 2).copy().view("<u2").astype(np.uint32)
                        << 16).view(np.float32).astype(np.float64)
                bound = bound + 2.0**-8 * np.abs(ref)
            check = written & np.isfinite(ref)
            bad = int((check & ~(np.abs(vals - ref) <= bound)).sum())
        self.sb.expect(bad == 0, f"{what}: {bad} of {int(check.sum())} results outside the "
                       "float64 bound")
        nan_bad = int((written & np.isnan(ref) & ~np.isnan(vals)).sum())
        self.sb.expect(nan_bad == 0, f"{what}: {nan_bad} results of a NaN reference are not "
                       "NaN")
        self.logger.info(f"{what}: {int(written.sum())} results written, {int(check.sum())} "
                         "checked against float64")

    async def body(self):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        await self.run_case(0xB0, "keep list, COUNT below M", "e4m3", 2 * rows + 3,
                            2 * cols + 1, 20, count=rows + 2)
        await self.run_case(0xB1, "HM_N", "e5m2", rows + 1, 4 * cols, 16, mask=0b0101,
                            hm_n=True)
        await self.run_case(0xB2, "HM_K", "e4m3", rows, 2 * cols + 3, 40, mask=0b10110,
                            hm_k=True, specials=2)
        await self.run_case(0xB3, "keep list with HM_N and HM_K", "e5m2", 2 * rows,
                            3 * cols, 24, count=rows + 1, mask=0b011, hm_n=True, hm_k=True,
                            out_fmt="bf16")
        await self.run_case(0xB4, "C_TRANS", "e5m2", rows + 3, 2 * cols + 1, 17,
                            c_trans=True, out_fmt="bf16", specials=2)
        await self.run_case(0xB5, "C_TRANS, FP32", "e4m3", 2 * rows + 1, cols + 2, 9,
                            c_trans=True)
