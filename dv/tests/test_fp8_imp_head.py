"""Head importance (IMP_HEAD without GROUPED) of FP8 MATMULs.

Descriptors, jobs and numerics, "FP8 inputs", Modes: IMP_HEAD runs with FP8
inputs as BF16 allows it; with it the vector unit sums ``|v|`` (the FP32
``v`` of the floating-point output path) of every column over the rows of
its column block in ascending order, each add ``fl`` from ``+0``, and sends
the column sums, columns ascending, as updates of head IMP_HIDX (attention
sequencer page, "Extensions of other units"). One job per case clears the
tables, runs one FP8 MATMUL with IMP_HEAD, stores the table image and copies
it and the output to memory. Cases: E4M3 to FP32 output onto head 0 (M over
three row tiles, N over two column blocks of the smallcell), E5M2 with a
negative scale column and FP32 output onto the last head. The head scores
must equal the float32 sums of ``|v|`` formed in the test from the stored
FP32 outputs (``v`` is the stored word) bit for bit, the token scores stay
zero, the memory image (outputs, table image, records) must match the
model, and the outputs lie within the bound of the even/odd order around
float64 NumPy on the operands decoded by ml_dtypes.
"""

import numpy as np
import pyuvm

from env.nh_att_ext_test import NhAttExtTest, round8
from env.nh_fp8_array_case import fp8_f64, fp8_finite_codes
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_FP8_IMP_HEAD = 0xF81E
U = 2.0**-24


def f32(x):
    return np.asarray(x, dtype=np.float32)


def head_updates(table, hidx, v, max_heads):
    """The head table after one IMP_HEAD MATMUL without GROUPED whose
    floating-point path gives ``v`` [M, N] (float32)."""
    table = table.copy()
    if hidx >= max_heads:
        return table
    for c in range(v.shape[1]):
        acc = np.float32(0.0)
        for r in range(v.shape[0]):
            acc = np.float32(acc + np.float32(abs(v[r, c])))
        table[hidx] = np.float32(table[hidx] + acc)
    return table


@pyuvm.test()
class TestFp8ImpHead(NhAttExtTest):
    """IMP_HEAD of FP8 MATMULs: the column sums of |v| onto IMP_HIDX."""

    SEED = SEED_FP8_IMP_HEAD
    CYCLE_LIMIT = 800_000

    async def run_fp8(self, job, name, fmt, m, n, k, hidx, negative_col=None):
        cfg, rng = self.cfg, self.rng
        in_fmt = {"e4m3": D.FMT_FP8E4M3, "e5m2": D.FMT_FP8E5M2}[fmt]
        a = fp8_finite_codes(rng, (m, k), fmt, spread=3)
        b = fp8_finite_codes(rng, (n, k), fmt, spread=3)  # [N][K]
        a_st, b_st = round8(k), round8(k)
        a_img = np.zeros((m, a_st), np.uint8)
        a_img[:, :k] = a
        b_img = np.zeros((n, b_st), np.uint8)
        b_img[:, :k] = b
        bias = f32(rng.uniform(-1, 1, n))
        scale = f32(rng.uniform(0.5, 2.0, n))
        if negative_col is not None:
            scale[negative_col] = -scale[negative_col]
        recs = b"".join(bias[i:i + 1].astype("<f4").tobytes()
                        + scale[i:i + 1].astype("<f4").tobytes() + bytes(8) for i in range(n))
        c_st = round8(4 * n)
        cmd = D.matmul(job, self.SA, self.SB, self.SC, self.SP, m, n, k, a_st, b_st, c_st,
                       a_signed=False, b_signed=False, in_fmt=in_fmt, out_fmt=D.OUT_FP32,
                       bias=True, imp_head=True, imp_hidx=hidx, fence=True)
        inputs = [(self.SA, a_img.tobytes()), (self.SB, b_img.tobytes()), (self.SP, recs)]
        got, img, exp = await self.run_body(job, name, inputs, [cmd], [(self.SC, m * c_st)],
                                            image=True, clear=(cfg.max_tokens, cfg.max_heads))
        self.sb.expect(exp == D.ST_OK, f"{name}: model status {exp}, expected OK")
        v = got[self.SC].view("<f4").reshape(m, c_st // 4)[:, :n]
        want = head_updates(np.zeros(cfg.max_heads, np.float32), hidx, v,
                            cfg.max_heads).view(np.uint32)
        dut = self.head_table(img)
        self.sb.expect(np.array_equal(dut, want), f"{name}: head table "
                       f"{[hex(x) for x in dut]}, expected {[hex(x) for x in want]}")
        self.sb.expect(not self.token_table(img).any(),
                       f"{name}: a MATMUL with IMP_HEAD changed the token table")
        fa, fb = fp8_f64(a, fmt), fp8_f64(b, fmt).T
        ref = (fa @ fb + bias.astype(np.float64)[None, :]) * scale.astype(np.float64)[None, :]
        terms = np.abs(fa) @ np.abs(fb)
        nterm = (k + 1) // 2 + 1
        bound = ((nterm * U / (1 - nterm * U)) * terms
                 + U * (terms + np.abs(bias.astype(np.float64))[None, :]))
        bound = bound * np.abs(scale.astype(np.float64))[None, :] + U * np.abs(ref) + 2.0**-120
        bad = int((np.abs(v.astype(np.float64) - ref) > bound).sum())
        self.sb.expect(bad == 0, f"{name}: {bad} FP32 outputs outside the float64 bound")
        self.logger.info(f"{name}: head {hidx} score {dut[hidx]:#010x}, {m * n} outputs")

    async def body(self):
        await self.log_desc()
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        await self.run_fp8(0xA1, "E4M3 onto head 0", "e4m3", 3 * rows - 1, 2 * cols - 1, 19, 0)
        await self.run_fp8(0xA2, "E5M2, a negative scale, the last head", "e5m2", rows + 2,
                           cols + 2, 24, self.cfg.max_heads - 1, negative_col=1)
