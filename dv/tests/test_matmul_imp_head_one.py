"""Head importance of a plain MATMUL (IMP_HEAD without GROUPED, the PV of
many-query attention) against the model and an independent NumPy
evaluation of the attention sequencer page ("Extensions of other units")
and Descriptors, jobs and numerics ("MATMUL mode word"): word 14 bits 7:0
IMP_HIDX; for every output column the sum of ``|v|`` (the FP32 ``v`` of the
floating-point output path, before the output conversion) over the rows
of its column block in ascending order, each add ``fl`` from ``+0``, is
sent as an update of head IMP_HIDX, columns in ascending order, so the
head table takes ``s_h = fl(s_h + sum_n)`` for n = 0, 1, ...; a head index
at or above MAX_HEADS is not sent, and the outputs are those of the plain
MATMUL.

One job per case clears the tables, runs its MATMULs with IMP_HEAD, then
stores the table image and copies it and the outputs to memory. Cases
(smallcell: 4x4 array, MAX_HEADS 4), each with M over several array row
tiles and N over several column blocks, partial ones included:

* the PV shape of MANY: A = u8 probabilities, B_KMAJOR values with a zero
  point, FP_PATH to INT8 with OUT_ZP, two MATMULs onto the same head (the
  second adds to the first's sums);
* row-major B, C_TRANS, bias, BF16 output, the last head;
* BF16 inputs and BF16 weights to FP32 output (``v`` is the stored word);
* FP_PATH to INT32 with a keep list (KL_TOKENS: M becomes COUNT);
* IMP_HIDX 4 and 0x80 (at or above MAX_HEADS): outputs written, no update.

The head scores must equal the float32 sums bit for bit (for BF16 inputs
the sums are formed in the test from the model's FP32 outputs, since the
BF16 accumulation order is the model's), the token scores stay zero, and
the memory image (outputs, table image, records) must match the model.
"""

import ml_dtypes
import numpy as np
import pyuvm

from env.nh_att_ext_test import NhAttExtTest, round8
from env.nh_matmul_mode_test import wrap32
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_MM_IMP_HEAD_ONE = 0x6C1E


def f32(x):
    return np.asarray(x, dtype=np.float32)


def head_updates(table, hidx, v, max_heads):
    """The head table after one IMP_HEAD MATMUL without GROUPED whose
    floating-point path gives ``v`` [M, N] (float32): per column the sum of
    ``|v|`` over the rows in order from +0, then the columns in order onto
    head ``hidx``."""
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
class TestMatmulImpHeadOne(NhAttExtTest):
    """IMP_HEAD without GROUPED: every column's sum to head IMP_HIDX."""

    SEED = SEED_MM_IMP_HEAD_ONE
    CYCLE_LIMIT = 800_000

    def records(self, n, bias, scale, zb):
        return b"".join(np.array([int(bias[i]) & 0xFFFFFFFF], "<u4").tobytes()
                        + f32(scale[i:i + 1]).astype("<f4").tobytes()
                        + bytes([0, int(zb[i]) & 0xFF]) + bytes(6) for i in range(n))

    def int8_case(self, m, n, k, a_signed, b_kmajor, a_zp):
        """(a [M, K], A bytes, A stride, b [K, N], B bytes, B stride)."""
        rng = self.rng
        a = rng.integers(-128, 128, (m, k)) if a_signed else rng.integers(0, 256, (m, k))
        a_st = round8(k) + 8 * int(rng.integers(0, 2))
        a_img = np.zeros((m, a_st), dtype=np.uint8)
        a_img[:, :k] = a & 0xFF
        b = rng.integers(-128, 128, (k, n))
        if b_kmajor:
            b_st = round8(n)
            b_img = np.zeros((k, b_st), dtype=np.uint8)
            b_img[:, :n] = b & 0xFF
        else:
            b_st = round8(k)
            b_img = np.zeros((n, b_st), dtype=np.uint8)
            b_img[:, :k] = b.T & 0xFF
        return a, a_img.tobytes(), a_st, b, b_img.tobytes(), b_st

    @staticmethod
    def v_int8(a, b, a_zp, zb, bias, scale, bias_en):
        acc = (np.asarray(a, np.int64) - a_zp) @ (np.asarray(b, np.int64) - zb[None, :])
        if bias_en:
            acc = acc + np.asarray(bias, np.int64)[None, :]
        return (wrap32(acc).astype(np.float32) * f32(scale)[None, :]).astype(np.float32)

    async def run_case(self, job, name, inputs, cmds, outs, hidx_v):
        """One job; ``hidx_v`` the (IMP_HIDX, v) of each command in order, or
        (IMP_HIDX, None) where ``v`` comes from the model's FP32 output."""
        cfg = self.cfg
        got, img, exp = await self.run_body(job, name, inputs, cmds, outs, image=True,
                                            clear=(cfg.max_tokens, cfg.max_heads))
        self.sb.expect(exp == D.ST_OK, f"{name}: model status {exp}, the job expects OK")
        table = np.zeros(cfg.max_heads, dtype=np.float32)
        for hidx, v in hidx_v:
            table = head_updates(table, hidx, v, cfg.max_heads)
        want = table.view(np.uint32)
        dut = self.head_table(img)
        bad = int((dut != want).sum())
        self.sb.expect(bad == 0, f"{name}: head table {[hex(x) for x in dut]}, expected "
                       f"{[hex(x) for x in want]} ({bad} of {cfg.max_heads} differ)")
        mod = self.head_table(self.model_img)
        self.sb.expect(np.array_equal(mod, want),
                       f"{name}: the model's head table {[hex(x) for x in mod]} and NumPy "
                       f"{[hex(x) for x in want]} disagree")
        self.sb.expect(not self.token_table(img).any(),
                       f"{name}: a MATMUL with IMP_HEAD changed the token table")
        return got

    async def pv_shape(self, job):
        """MANY's PV: A = P (u8), B_KMAJOR V with V_ZP, FP_PATH to INT8, two
        MATMULs onto head 1 (sums accumulate)."""
        rng = self.rng
        m, n, k = 6, 8, 12
        hidx = 1
        a, a_img, a_st, b, b_img, b_st = self.int8_case(m, n, k, False, True, 0)
        zb = np.full(n, int(rng.integers(-6, 6)))
        scale = f32(rng.uniform(0.5, 2.0, n) * 2.0**-10)
        scale[1] = -scale[1]  # a negative v: the sums take |v|
        bias = np.zeros(n, dtype=np.int64)
        recs = self.records(n, bias, scale, zb)
        out_zp = 5
        c_st = round8(n)
        c2 = self.SC + m * c_st
        kw = dict(a_signed=False, b_signed=True, b_kmajor=True, out_fmt="int8", out_zp=out_zp,
                  bias=False, fp_path=True, imp_head=True, imp_hidx=hidx, fence=True)
        cmds = [D.matmul(job, self.SA, self.SB, self.SC, self.SP, m, n, k, a_st, b_st, c_st,
                         **kw),
                D.matmul(job, self.SA, self.SB, c2, self.SP, m - 1, n, k, a_st, b_st, c_st,
                         **kw)]
        inputs = [(self.SA, a_img), (self.SB, b_img), (self.SP, recs)]
        v = self.v_int8(a, b, 0, zb, bias, scale, False)
        got = await self.run_case(job, "PV shape to INT8", inputs, cmds,
                                  [(self.SC, 2 * m * c_st)], [(hidx, v), (hidx, v[:m - 1])])
        ref = np.clip(np.rint(v.astype(np.float64)).astype(np.int64) + out_zp, -128, 127)
        out = got[self.SC].view(np.int8).reshape(2 * m, c_st)[:, :n].astype(np.int64)
        self.sb.expect(np.array_equal(out[:m], ref) and np.array_equal(out[m:2 * m - 1],
                                                                       ref[:m - 1]),
                       "PV shape to INT8: outputs differ from NumPy")

    async def ctrans_bf16_out(self, job):
        """Row-major B, C_TRANS, bias, BF16 output onto the last head."""
        rng = self.rng
        m, n, k = 9, 6, 16
        hidx = self.cfg.max_heads - 1
        a_zp = int(rng.integers(-4, 4))
        a, a_img, a_st, b, b_img, b_st = self.int8_case(m, n, k, True, False, a_zp)
        zb = rng.integers(-5, 5, n)
        bias = rng.integers(-3000, 3000, n)
        scale = f32(rng.uniform(0.5, 2.0, n) * 2.0**-9)
        scale[0] = -scale[0]
        recs = self.records(n, bias, scale, zb)
        c_st = round8(2 * m)
        cmd = D.matmul(job, self.SA, self.SB, self.SC, self.SP, m, n, k, a_st, b_st, c_st,
                       a_signed=True, b_signed=True, a_zp=a_zp & 0xFF, out_fmt="bf16",
                       bias=True, c_trans=True, fp_path=True, imp_head=True, imp_hidx=hidx,
                       fence=True)
        v = self.v_int8(a, b, a_zp, zb, bias, scale, True)
        got = await self.run_case(job, "C_TRANS, bias, BF16 out",
                                  [(self.SA, a_img), (self.SB, b_img), (self.SP, recs)], [cmd],
                                  [(self.SC, n * c_st)], [(hidx, v)])
        ref = v.astype(ml_dtypes.bfloat16).view(np.uint16)
        out = got[self.SC].view("<u2").reshape(n, c_st // 2)[:, :m]
        self.sb.expect(np.array_equal(out, ref.T),
                       "C_TRANS, bias, BF16 out: outputs differ from NumPy")

    async def bf16_inputs(self, job):
        """BF16 A and B to FP32 output onto head 0."""
        rng = self.rng
        m, n, k = 7, 5, 8
        hidx = 0
        a = rng.uniform(-2, 2, (m, k)).astype(ml_dtypes.bfloat16)
        b = rng.uniform(-2, 2, (n, k)).astype(ml_dtypes.bfloat16)
        a_st, b_st = round8(2 * k), round8(2 * k)
        a_img = np.zeros((m, a_st // 2), dtype=np.uint16)
        a_img[:, :k] = a.view(np.uint16)
        b_img = np.zeros((n, b_st // 2), dtype=np.uint16)
        b_img[:, :k] = b.view(np.uint16)
        bias = f32(rng.uniform(-1, 1, n)).view(np.uint32)
        scale = f32(rng.uniform(0.5, 2.0, n))
        recs = self.records(n, bias, scale, np.zeros(n, dtype=np.int64))
        c_st = round8(4 * n)
        cmd = D.matmul(job, self.SA, self.SB, self.SC, self.SP, m, n, k, a_st, b_st, c_st,
                       a_signed=False, b_signed=False, in_fmt=D.FMT_BF16, out_fmt=D.OUT_FP32,
                       bias=True, imp_head=True, imp_hidx=hidx, fence=True)
        inputs = [(self.SA, a_img.astype("<u2").tobytes()),
                  (self.SB, b_img.astype("<u2").tobytes()), (self.SP, recs)]
        cfg = self.cfg
        got, img, exp = await self.run_body(job, "BF16 inputs", inputs, [cmd],
                                            [(self.SC, m * c_st)], image=True,
                                            clear=(cfg.max_tokens, cfg.max_heads))
        self.sb.expect(exp == D.ST_OK, f"BF16 inputs: model status {exp}, expected OK")
        # v is the stored FP32 word; the model's accumulation order gives it.
        v = self.model_out[self.SC].view("<f4").reshape(m, c_st // 4)[:, :n]
        want = head_updates(np.zeros(cfg.max_heads, np.float32), hidx, v,
                            cfg.max_heads).view(np.uint32)
        dut = self.head_table(img)
        self.sb.expect(np.array_equal(dut, want), f"BF16 inputs: head table "
                       f"{[hex(x) for x in dut]}, expected {[hex(x) for x in want]}")
        self.sb.expect(not self.token_table(img).any(),
                       "BF16 inputs: a MATMUL with IMP_HEAD changed the token table")
        ref = (a.astype(np.float32) @ b.astype(np.float32).T + bias.view(np.float32)) * scale
        close = np.allclose(v, ref, rtol=2e-2, atol=2e-2)
        self.sb.expect(close, "BF16 inputs: the model's FP32 outputs are far from float32")

    async def keep_int32(self, job):
        """FP_PATH to INT32 with KL_TOKENS (M = COUNT) onto head 2."""
        rng = self.rng
        m, n, k = 8, 7, 8
        count = 5
        hidx = 2
        a, a_img, a_st, b, b_img, b_st = self.int8_case(m, n, k, True, True, 0)
        zb = rng.integers(-3, 3, n)
        bias = np.zeros(n, dtype=np.int64)
        scale = f32(rng.uniform(0.5, 2.0, n) * 2.0**-6)
        recs = self.records(n, bias, scale, zb)
        c_st = round8(4 * n)
        cmd = D.matmul(job, self.SA, self.SB, self.SC, self.SP, m, n, k, a_st, b_st, c_st,
                       a_signed=True, b_signed=True, b_kmajor=True, out_fmt="int32",
                       bias=False, fp_path=True, imp_head=True, imp_hidx=hidx, kl=1,
                       kl_tokens=True, fence=True)
        slot = D.keep_slot(sorted(rng.choice(64, count, replace=False).tolist()))
        inputs = [(self.SA, a_img), (self.SB, b_img), (self.SP, recs),
                  (self.slot_addr(1), slot)]
        v = self.v_int8(a, b, 0, zb, bias, scale, False)[:count]
        got = await self.run_case(job, "keep list, INT32", inputs, [cmd],
                                  [(self.SC, m * c_st)], [(hidx, v)])
        ref = np.rint(v.astype(np.float64)).astype(np.int64)
        out = got[self.SC].view("<i4").reshape(m, c_st // 4)[:count, :n]
        self.sb.expect(np.array_equal(out, ref), "keep list, INT32: outputs differ from NumPy")

    async def no_head(self, job):
        """IMP_HIDX at or above MAX_HEADS: no update, outputs written."""
        rng = self.rng
        m, n, k = 5, 5, 8
        a, a_img, a_st, b, b_img, b_st = self.int8_case(m, n, k, False, False, 0)
        zb = np.zeros(n, dtype=np.int64)
        bias = np.zeros(n, dtype=np.int64)
        scale = f32(rng.uniform(0.5, 2.0, n) * 2.0**-8)
        recs = self.records(n, bias, scale, zb)
        c_st = round8(n)
        hidxs = (self.cfg.max_heads, 0x80)
        cmds = [D.matmul(job, self.SA, self.SB, self.SC + i * m * c_st, self.SP, m, n, k, a_st,
                         b_st, c_st, a_signed=False, b_signed=True, out_fmt="int8",
                         bias=False, fp_path=True, imp_head=True, imp_hidx=h, fence=True)
                for i, h in enumerate(hidxs)]
        v = self.v_int8(a, b, 0, zb, bias, scale, False)
        got = await self.run_case(job, "IMP_HIDX at or above MAX_HEADS",
                                  [(self.SA, a_img), (self.SB, b_img), (self.SP, recs)], cmds,
                                  [(self.SC, 2 * m * c_st)], [(h, v) for h in hidxs])
        ref = np.clip(np.rint(v.astype(np.float64)).astype(np.int64), -128, 127)
        out = got[self.SC].view(np.int8).reshape(2 * m, c_st)[:, :n].astype(np.int64)
        self.sb.expect(np.array_equal(out, np.vstack([ref, ref])),
                       "IMP_HIDX at or above MAX_HEADS: outputs differ from NumPy")

    async def body(self):
        await self.log_desc()
        await self.pv_shape(0x91)
        await self.ctrans_bf16_out(0x92)
        await self.bf16_inputs(0x93)
        await self.keep_int32(0x94)
        await self.no_head(0x95)
        self.logger.info("IMP_HEAD without GROUPED: five cases checked")
