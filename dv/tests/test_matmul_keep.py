"""MATMUL over a keep list (M = COUNT) and with head masks, against the
model and an independent NumPy evaluation.

Each case writes a keep-list slot by DMA, loads A, B, the parameter records
and a random fill of the output region, runs one MATMUL naming the slot,
and copies the output region back. Cases: COUNT below M (INT32 output),
COUNT = M (INT8 output), COUNT = 0 (nothing written), COUNT above M
(DESC_ERR), HM_N with HEAD_N = ARRAY_COLS (pruned heads' columns keep the
fill), HM_K with HEAD_K = 8 (pruned heads' K ranges left out of the sums),
both with a keep list. DESC runs at log severity throughout, so every case
runs. INT32 results are checked here: rows below COUNT, columns of kept
heads, sums over kept K ranges; the memory image against the model.
"""

import numpy as np
import pyuvm

from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_MM_KEEP = 0x4EE9


@pyuvm.test()
class TestMatmulKeep(NhSelectTest):
    """Keep-list COUNT and head masks of MATMUL."""

    SEED = SEED_MM_KEEP
    CYCLE_LIMIT = 400_000

    async def run_case(self, job, name, m, n, k, count=None, mask=None, hm_n=False, hm_k=False,
                       out_fmt="int32", status=D.ST_OK):
        rng, cfg = self.rng, self.cfg
        a = rng.integers(0, 256, (m, k), dtype=np.uint8)
        b = rng.integers(-128, 128, (n, k)).astype(np.int8)
        bias = rng.integers(-1000, 1000, n)
        mult = rng.integers(1 << 28, 1 << 30, n)
        shift = rng.integers(0, 8, n)
        a_st, b_st = -(-k // 8) * 8, -(-k // 8) * 8
        width = 4 * n if out_fmt == "int32" else n
        c_st = -(-width // 8) * 8
        sa, sb, sc, sp = 0x0000, 0x0800, 0x1000, 0x1C00
        head_n = cfg.array_cols if hm_n else 0
        head_k = 8 if hm_k else 0
        slot = job % 4
        body = [self.bytes_in(job, 0, D.keep_slot(range(count or 0), mask or 0),
                              self.slot_addr(slot)),
                self.bytes_in(job, 1, np.pad(a, ((0, 0), (0, a_st - k))).tobytes(), sa),
                self.bytes_in(job, 2, np.pad(b, ((0, 0), (0, b_st - k))).tobytes(), sb),
                self.bytes_in(job, 3, D.param_records(bias, mult, shift, 0), sp),
                self.bytes_in(job, 0, self.fill_random(m * c_st), sc),
                D.fence(job),
                D.matmul(job, sa, sb, sc, sp, m, n, k, a_st, b_st, c_st, out_fmt=out_fmt,
                         bias=True, kl=slot, kl_tokens=count is not None,
                         kl_heads=mask is not None, hm_n=hm_n, hm_k=hm_k, head_n=head_n,
                         head_k=head_k)]
        out, c_mem = self.spad_out(job, 1, sc, m * c_st, fence=True)
        body.append(out)
        fill = None
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, f"{name}: the job halted its ring")
        self.model.run()
        self.check_record(rec, job, status)
        if out_fmt == "int32" and status == D.ST_OK:
            rows = m if count is None else count
            a64 = a.astype(np.int64)
            if hm_k:
                keep_k = np.array([mask >> (kk // 8) & 1 for kk in range(k)], bool)
                a64 = a64 * keep_k[None, :]
            ref = a64 @ b.astype(np.int64).T + bias[None, :]
            ref = ((ref + (1 << 31)) % (1 << 32)) - (1 << 31)
            raw = np.frombuffer(self.mem.read_bytes(c_mem, m * c_st), np.uint8).reshape(m, c_st)
            got = raw[:, :4 * n].copy().view("<i4")
            cols = [c for c in range(n) if not hm_n or mask >> (c // head_n) & 1]
            bad = int((got[:rows][:, cols] != ref[:rows][:, cols]).sum())
            self.sb.expect(bad == 0, f"{name}: {bad} INT32 results differ from NumPy")
            fill = len(cols)
        self.logger.info(f"{name}: M={m} N={n} K={k} COUNT={count} mask={mask} "
                         f"columns checked {fill}")
        self.check_all(f"memory after {name}")

    async def body(self):
        cols = self.cfg.array_cols
        # DESC at log severity, so that a failing case leaves the ring
        # running and every case runs.
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        await self.run_case(0xC0, "COUNT below M", 11, 6, 20, count=7)
        await self.run_case(0xC1, "COUNT = M, INT8 output", 9, 5, 24, count=9, out_fmt="int8")
        await self.run_case(0xC2, "COUNT = 0", 6, 4, 8, count=0)
        await self.run_case(0xC6, "COUNT above M", 4, 4, 8, count=5, status=D.ST_DESC_ERR)
        await self.run_case(0xC3, "HM_N", 5, 4 * cols, 16, mask=0b0110, hm_n=True)
        await self.run_case(0xC4, "HM_K", 6, 7, 32, mask=0b1011, hm_k=True)
        await self.run_case(0xC5, "keep list with HM_N and HM_K", 10, 3 * cols, 24, count=6,
                            mask=0b101, hm_n=True, hm_k=True)
