"""Grouped MATMUL chained over several K chunks with ACC_C (the INT32
partials of the previous chunk added to acc before the output path), the
last chunk on the floating-point output path (FP_PATH) with INT8, INT32 or
BF16 output, against the model and an independent NumPy evaluation of the
attention sequencer page's formulas ("Extensions of other units"):

acc'(m, n) = wrap32(acc(m, n) + partial at ACC + n*ACC_STRIDE + 4m) with
C_TRANS (``ACC + m*ACC_STRIDE + 4n`` without), then ``v = fl(fl(wrap32(acc'
+ bias)) * scale)`` and the output conversion of the floating-point path.

The chain has the shape of the single query's PV: A = the V rows of a chunk
of tokens ``[token][head][dim]`` (A_GKMAJOR, A_GSTRIDE = D), B = the u8 rows
``[head][token]`` (B_GSTRIDE), M = D, N = heads, GROUP_K = the chunk's
tokens; chunk 0 stores INT32 partials, the middle chunks read and rewrite
them in place, the last one writes the output. Cases: C_TRANS with INT8 and
BF16 output over four and three chunks, a short last chunk, a pruned head
(GROUP_SKIP) whose output column keeps its bytes, and a row-major (no
C_TRANS) chain to INT32. The result must equal one MATMUL over the whole K
range, element by element.
"""

import ml_dtypes
import numpy as np
import pyuvm

from env.nh_att_ext_test import NhAttExtTest, round8
from env.nh_matmul_mode_test import wrap32
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_MM_ACC_C = 0x6CAC
CHUNK = 8  # tokens per chunk (RC of the smallcell: the B offsets stay whole words)


@pyuvm.test()
class TestMatmulAccC(NhAttExtTest):
    """ACC_C chains with FP_PATH and C_TRANS over several chunks."""

    SEED = SEED_MM_ACC_C
    CYCLE_LIMIT = 600_000

    async def chain(self, job, name, heads, dim, tokens, out_fmt, c_trans=True, skip=0):
        rng = self.rng
        e = heads * dim
        v = rng.integers(-128, 128, (tokens, heads, dim))
        tp = round8(tokens)
        p = rng.integers(0, 256, (heads, tokens))
        p_img = np.zeros((heads, tp), dtype=np.uint8)
        p_img[:, :tokens] = p
        v_zp = int(rng.integers(-6, 6))
        zb = rng.integers(0, 4, heads)
        bias = rng.integers(-5000, 5000, heads)
        scale = (rng.uniform(0.5, 2.0, heads) * 2.0**-12).astype(np.float32)
        recs = b"".join(np.array([int(bias[i]) & 0xFFFFFFFF], "<u4").tobytes()
                        + scale[i:i + 1].astype("<f4").tobytes() + bytes([0, int(zb[i])])
                        + bytes(6) for i in range(heads))
        size = {"int8": 1, "int32": 4, "bf16": 2}[out_fmt]
        if c_trans:
            acc_st, c_st = 4 * dim, round8(dim * size)
            c_bytes = heads * c_st
        else:
            acc_st, c_st = round8(4 * heads), round8(heads * size)
            c_bytes = dim * c_st
        assert tokens * e <= self.SB - self.SA and c_bytes <= self.SACC - self.SC
        fill = self.fill_random(c_bytes)
        out_zp = int(rng.integers(-5, 5))
        cmds = []
        nc = -(-tokens // CHUNK)
        for c in range(nc):
            n_c = min(CHUNK, tokens - c * CHUNK)
            last = c == nc - 1
            kw = dict(a_signed=True, b_signed=False, a_zp=v_zp & 0xFF, grouped=True,
                      group_k=n_c, c_trans=c_trans, a_gkmajor=True, a_gstride=dim,
                      b_gstride=True, group_skip=skip, fence=True)
            if c > 0:
                kw.update(acc=self.SACC, acc_stride=acc_st)
            if last:
                kw.update(out_fmt=out_fmt, bias=True, fp_path=True, out_zp=out_zp & 0xFF)
                dst, dst_st = self.SC, c_st
            else:
                kw.update(out_fmt="int32", bias=False)
                dst, dst_st = self.SACC, acc_st
            cmds.append(D.matmul(job, self.SA + c * CHUNK * e, self.SB + c * CHUNK, dst,
                                 self.SP, dim, heads, heads * n_c, e, tp, dst_st, **kw))
        inputs = [(self.SA, (v.reshape(-1) & 0xFF).astype(np.uint8).tobytes()),
                  (self.SB, p_img.tobytes()), (self.SP, recs), (self.SC, bytes(fill))]
        got, _, exp = await self.run_body(job, name, inputs, cmds, [(self.SC, c_bytes)])
        self.sb.expect(exp == D.ST_OK, f"{name}: model status {exp}, the case expects OK")
        acc = np.einsum("thd,ht->dh", v - v_zp, p - zb[:, None])
        f = wrap32(acc + bias[None, :]).astype(np.float32)
        val = (f * scale[None, :]).astype(np.float32)
        if out_fmt == "int8":
            ref = np.clip(np.rint(val.astype(np.float64)) + out_zp, -128, 127).astype(
                np.int64) & 0xFF
        elif out_fmt == "int32":
            ref = np.rint(val.astype(np.float64)).astype(np.int64) & 0xFFFFFFFF
        else:
            ref = val.astype(ml_dtypes.bfloat16).view(np.uint16).astype(np.int64)
        out = self.elements(got[self.SC], dim, heads, c_st, size, c_trans)
        prev = self.elements(np.frombuffer(bytes(fill), np.uint8), dim, heads, c_st, size,
                             c_trans)
        cols = [h for h in range(heads) if not skip >> h & 1]
        bad = int((out[:, cols] != ref[:, cols]).sum())
        self.sb.expect(bad == 0, f"{name}: {bad} outputs differ from NumPy over the whole "
                       "K range")
        mod = self.elements(self.model_out[self.SC], dim, heads, c_st, size, c_trans)
        disagree = int((mod[:, cols] != ref[:, cols]).sum())
        self.sb.expect(disagree == 0, f"{name}: the model and NumPy disagree on {disagree} "
                       "outputs")
        skipped = [h for h in range(heads) if skip >> h & 1]
        moved = int((out[:, skipped] != prev[:, skipped]).sum())
        self.sb.expect(moved == 0, f"{name}: {moved} elements of a skipped head were written")
        self.logger.info(f"{name}: {nc} chunks, H={heads} D={dim} T={tokens} {out_fmt} "
                         f"C_TRANS={int(c_trans)}: {dim * len(cols)} outputs checked")

    async def body(self):
        await self.log_desc()
        await self.chain(0x80, "four chunks to INT8", 4, 16, 32, "int8")
        await self.chain(0x81, "three chunks to BF16, short last chunk", 3, 16, 21, "bf16")
        await self.chain(0x82, "two chunks with a skipped head", 4, 16, 13, "int8", skip=0b0100)
        await self.chain(0x83, "row-major chain to INT32", 2, 32, 24, "int32", c_trans=False)
