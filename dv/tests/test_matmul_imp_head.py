"""Head importance of a grouped MATMUL (IMP_HEAD) against the model and an
independent NumPy evaluation of the attention sequencer page ("Extensions
of other units"): for each output column that is not skipped, the sum of
``|v|`` (the FP32 ``v`` of the floating-point output path, before the
output conversion) over the rows in ascending order, each add ``fl`` from
``+0``, goes out on the head stream once the column's last row tile has
drained and updates the head table, ``s_h[n] = fl(s_h[n] + sum)``.

One job clears the tables, runs a PV-shaped MATMUL (A_GKMAJOR, B_GSTRIDE,
C_TRANS, M over several array row tiles) with FP_PATH and IMP_HEAD to INT8,
a second one to BF16 with GROUP_SKIP and a KL_HEADS head mask (the skipped
heads get no update), and a third with IMP_HEAD onto the same heads (the
sums accumulate in the table), then stores the table image and copies it
and the outputs to memory. The head scores must equal the float32 sums
bit for bit, the token scores stay zero, and the memory image must match
the model.
"""

import numpy as np
import pyuvm

from env.nh_att_ext_test import NhAttExtTest, round8
from env.nh_matmul_mode_test import wrap32
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_MM_IMP_HEAD = 0x6C1D


@pyuvm.test()
class TestMatmulImpHead(NhAttExtTest):
    """IMP_HEAD sums into the head table, with skipped heads."""

    SEED = SEED_MM_IMP_HEAD
    CYCLE_LIMIT = 500_000

    def operands(self, heads, dim, tokens):
        rng = self.rng
        v = rng.integers(-128, 128, (tokens, heads, dim))
        p = rng.integers(0, 256, (heads, tokens))
        tp = round8(tokens)
        p_img = np.zeros((heads, tp), dtype=np.uint8)
        p_img[:, :tokens] = p
        scale = (rng.uniform(0.5, 2.0, heads) * 2.0**-10).astype(np.float32)
        scale[0] = -scale[0]  # negative values: the sums take |v|
        recs = b"".join(bytes(4) + scale[i:i + 1].astype("<f4").tobytes() + bytes(8)
                        for i in range(heads))
        return v, p, p_img, tp, scale, recs

    @staticmethod
    def v_of(v, p, scale, v_zp):
        acc = np.einsum("thd,ht->dh", v - v_zp, p)
        return (wrap32(acc).astype(np.float32) * scale[None, :]).astype(np.float32)

    @staticmethod
    def head_sums(val, cols):
        sums = np.zeros(val.shape[1], dtype=np.float32)
        for c in cols:
            acc = np.float32(0.0)
            for r in range(val.shape[0]):
                acc = np.float32(acc + np.float32(abs(val[r, c])))
            sums[c] = acc
        return sums

    async def body(self):
        await self.log_desc()
        cfg = self.cfg
        heads, dim, tokens = cfg.max_heads, 16, 12
        v, p, p_img, tp, scale, recs = self.operands(heads, dim, tokens)
        e = heads * dim
        v_zp = 3
        job = 0x90
        c1, c2, c3 = self.SC, self.SC + 0x100, self.SC + 0x200
        common = dict(a_signed=True, b_signed=False, a_zp=v_zp, grouped=True, group_k=tokens,
                      c_trans=True, a_gkmajor=True, a_gstride=dim, b_gstride=True,
                      fp_path=True, imp_head=True, bias=False, fence=True)
        mask = 0b1110  # head 0 pruned by the head mask
        skip = 0b0100  # head 2 skipped by GROUP_SKIP
        cmds = [
            D.matmul(job, self.SA, self.SB, c1, self.SP, dim, heads, heads * tokens, e, tp, dim,
                     out_fmt="int8", **common),
            D.matmul(job, self.SA, self.SB, c2, self.SP, dim, heads, heads * tokens, e, tp,
                     2 * dim, out_fmt="bf16", group_skip=skip, kl=1, kl_heads=True, **common),
            D.matmul(job, self.SA, self.SB, c3, self.SP, dim, heads, heads * tokens, e, tp,
                     2 * dim, out_fmt="bf16", group_skip=0b0011, **common),
        ]
        inputs = [(self.SA, (v.reshape(-1) & 0xFF).astype(np.uint8).tobytes()),
                  (self.SB, p_img.tobytes()), (self.SP, recs),
                  (self.slot_addr(1), D.keep_slot([], mask))]
        outs = [(c1, heads * dim), (c2, 2 * heads * dim), (c3, 2 * heads * dim)]
        _, img, exp = await self.run_body(job, "IMP_HEAD", inputs, cmds, outs, image=True,
                                          clear=(cfg.max_tokens, heads))
        self.sb.expect(exp == D.ST_OK, f"model status {exp}, the job expects OK")
        val = self.v_of(v, p, scale, v_zp)
        every = list(range(heads))
        s1 = self.head_sums(val, every)
        s2 = self.head_sums(val, [h for h in every if mask >> h & 1 and not skip >> h & 1])
        s3 = self.head_sums(val, [2, 3])
        table = np.zeros(heads, dtype=np.float32)
        for s in (s1, s2, s3):
            table = (table + s).astype(np.float32)
        got = self.head_table(img)
        want = table.view(np.uint32)
        bad = int((got != want).sum())
        self.sb.expect(bad == 0, f"head table: {bad} of {heads} scores differ from the float32 "
                       f"sums (got {[hex(x) for x in got]}, expected {[hex(x) for x in want]})")
        mod = self.head_table(self.model_img)
        disagree = int((mod != want).sum())
        self.sb.expect(disagree == 0, f"head table: the model and NumPy disagree on {disagree} "
                       "scores")
        tok = self.token_table(img)
        self.sb.expect(not tok.any(), "a MATMUL with IMP_HEAD changed the token table")
        self.logger.info(f"IMP_HEAD: {heads} head scores of three MATMULs checked")
