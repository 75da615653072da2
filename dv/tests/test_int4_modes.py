"""MATMUL modes with INT4 weights: keep list, head masks, transposed store,
the floating-point output path and the INT4 descriptor rules.

Descriptors, jobs and numerics, "INT4 weights": every MATMUL mode that takes
INT8 weights takes INT4 weights (the keep list, HM_N with a head width that
is a multiple of 2*ARRAY_COLS, HM_K, C_TRANS, FP_PATH and the BF16 and
FP32 outputs); GROUPED, A_PLANE, HM_N with HEAD_N = ARRAY_COLS and the
reserved IN_FMT codes (5..15) are descriptor errors. Each case writes a keep-list slot
by DMA, loads A, the packed B, the parameter records (4-bit zero points,
random bits 7:4 of byte 9) and a random fill of the output region, runs
one MATMUL and copies the output region back. INT32 results are checked
against an independent NumPy evaluation on the unpacked weights (rows below
COUNT, columns of kept heads, sums over kept K ranges), every case's memory
image against the model. DESC runs at log severity, so every case runs.
"""

import numpy as np
import pyuvm

from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_INT4_MODES = 0x4E44


@pyuvm.test()
class TestInt4Modes(NhSelectTest):
    """Keep list, head masks, C_TRANS, FP_PATH and descriptor rules in INT4."""

    SEED = SEED_INT4_MODES
    CYCLE_LIMIT = 400_000

    async def run_case(self, job, name, m, n, k, count=None, mask=None, hm_n=False, hm_k=False,
                       out_fmt="int32", c_trans=False, fp_path=False, in_fmt="int4",
                       status=D.ST_OK, a_zp=None, **extra):
        rng, cfg = self.rng, self.cfg
        b_signed = bool(rng.integers(0, 2))
        a = rng.integers(0, 256, (m, k), dtype=np.uint8)
        b = rng.integers(-8, 8, (k, n)) if b_signed else rng.integers(0, 16, (k, n))
        zb = rng.integers(-8, 8, n) if b_signed else rng.integers(0, 16, n)
        a_zp = int(rng.integers(0, 256)) if a_zp is None else a_zp
        bias = rng.integers(-1000, 1000, n)
        mult = rng.integers(1 << 28, 1 << 30, n)
        shift = rng.integers(0, 8, n)
        recs = bytearray(D.param_records(bias, mult, shift, zb))
        if fp_path or out_fmt in ("bf16", "fp32"):
            # Floating-point path: bytes 4..7 an FP32 scale.
            for ch in range(n):
                recs[16 * ch + 4:16 * ch + 8] = np.float32(rng.uniform(1e-4, 1e-2)).tobytes()
        for ch in range(n):
            recs[16 * ch + 9] = (recs[16 * ch + 9] & 15) | (int(rng.integers(0, 16)) << 4)
        packed = D.pack_int4(b, fill=int(rng.integers(0, 16))).T  # [ceil(N/2)][K]
        a_st = b_st = -(-k // 8) * 8
        elem = {"int32": 4, "int8": 1, "bf16": 2, "fp32": 4}[out_fmt]
        rows_out, width = (n, m * elem) if c_trans else (m, n * elem)
        c_st = -(-width // 8) * 8
        sa, sb, sc, sp = 0x0000, 0x0800, 0x1000, 0x1C00
        head_n = 2 * cfg.array_cols if hm_n is True else int(hm_n or 0)
        head_k = 8 if hm_k else 0
        slot = job % 4
        body = [self.bytes_in(job, 0, D.keep_slot(range(count or 0), mask or 0),
                              self.slot_addr(slot)),
                self.bytes_in(job, 1, np.pad(a, ((0, 0), (0, a_st - k))).tobytes(), sa),
                self.bytes_in(job, 2, np.pad(packed, ((0, 0), (0, b_st - k))).tobytes(), sb),
                self.bytes_in(job, 3, bytes(recs), sp),
                self.bytes_in(job, 0, self.fill_random(rows_out * c_st), sc),
                D.fence(job),
                D.matmul(job, sa, sb, sc, sp, m, n, k, a_st, b_st, c_st, out_fmt=out_fmt,
                         bias=True, a_zp=a_zp, b_signed=b_signed, in_fmt=in_fmt, kl=slot,
                         kl_tokens=count is not None, kl_heads=mask is not None,
                         hm_n=bool(hm_n), hm_k=hm_k, head_n=head_n, head_k=head_k,
                         c_trans=c_trans, fp_path=fp_path, **extra)]
        out, c_mem = self.spad_out(job, 1, sc, rows_out * c_st, fence=True)
        body.append(out)
        checked = None
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, f"{name}: the job halted its ring")
        self.model.run()
        self.check_record(rec, job, status)
        if out_fmt == "int32" and status == D.ST_OK and not fp_path:
            rows = m if count is None else count
            da = a.astype(np.int64) - a_zp
            if hm_k:
                keep_k = np.array([mask >> (kk // 8) & 1 for kk in range(k)], bool)
                da = da * keep_k[None, :]
            ref = da @ (b.astype(np.int64) - zb[None, :]) + bias[None, :]
            ref = ((ref + (1 << 31)) % (1 << 32)) - (1 << 31)
            raw = np.frombuffer(self.mem.read_bytes(c_mem, rows_out * c_st),
                                np.uint8).reshape(rows_out, c_st)
            got = raw[:, :width].copy().view("<i4")
            if c_trans:
                got = got.T
            cols = [c for c in range(n) if not hm_n or mask >> (c // head_n) & 1]
            bad = int((got[:rows][:, cols] != ref[:rows][:, cols]).sum())
            self.sb.expect(bad == 0, f"{name}: {bad} INT32 results differ from NumPy")
            checked = len(cols)
        self.logger.info(f"{name}: M={m} N={n} K={k} COUNT={count} mask={mask} "
                         f"columns checked {checked}")
        self.check_all(f"memory after {name}")

    async def body(self):
        cols = self.cfg.array_cols
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        await self.run_case(0xD0, "keep list, COUNT below M", 11, 2 * cols + 3, 20, count=7)
        await self.run_case(0xD1, "keep list, INT8 output", 9, 2 * cols - 1, 24, count=9,
                            out_fmt="int8")
        await self.run_case(0xD2, "HM_N", 5, 8 * cols, 16, mask=0b0110, hm_n=True)
        await self.run_case(0xD3, "HM_K", 6, 3 * cols + 1, 32, mask=0b1011, hm_k=True)
        await self.run_case(0xD4, "keep list with HM_N and HM_K", 10, 6 * cols, 24, count=6,
                            mask=0b101, hm_n=True, hm_k=True)
        await self.run_case(0xD5, "C_TRANS", 7, 2 * cols + 1, 16, c_trans=True)
        await self.run_case(0xD6, "FP_PATH, INT32 output", 6, 3 * cols, 16, fp_path=True)
        await self.run_case(0xD7, "FP32 output", 6, 2 * cols + 2, 24, out_fmt="fp32")
        await self.run_case(0xD8, "BF16 output", 5, cols + 1, 16, out_fmt="bf16")
        # Descriptor rules of INT4 weights.
        await self.run_case(0xD9, "HM_N with HEAD_N = ARRAY_COLS", 5, 4 * cols, 16,
                            mask=0b0110, hm_n=cols, status=D.ST_DESC_ERR)
        await self.run_case(0xDA, "GROUPED", 4, cols, cols, grouped=True, group_k=1,
                            status=D.ST_DESC_ERR)
        # A nibble plane needs A_ZP 0: with it, only INT4 makes this an error.
        await self.run_case(0xDB, "A_PLANE", 4, cols, 16, a_plane="hi", a_zp=0,
                            status=D.ST_DESC_ERR)
        # IN_FMT 3 and 4 are the FP8 formats; 5..15 stay reserved.
        for job, code in ((0xDC, 5), (0xDD, 15)):
            await self.run_case(job, f"IN_FMT {code} (reserved)", 4, cols, 16, in_fmt=code,
                                status=D.ST_DESC_ERR)
