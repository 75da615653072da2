"""The vector unit's sub-operations of the attention sequencer (attention
sequencer page, "VEC sub-operations") against the model: one job loads the
exp and recip regions of the function table, INT32 scores ``[row][t]`` of
MAX_HEADS rows, low-plane scores and a keep list, then runs the page's
pass sequence as ordinary VEC commands:

* ATT_P1 with ATT_INIT over the first chunk and ATT_P1 from the stored
  state over the rest (ROW_MASK with a cleared row);
* ATT_FLAG (nothing written: the state copied out after it must equal the
  state copied out before it, and both the model's);
* ATT_P1 with B_MODE 1 on one row (``a + b`` stored in place over A,
  ATT_INIT), as the refetch rerun (A holds ``16*hi``, B ``lo``);
* ATT_P2 into a u8 buffer, over a row set;
* ATT_IMP without and with ATT_KLIST after an IMP_CLEAR (the token table
  image copied out).

Each intermediate buffer is copied to memory, so the memory image
comparison with the model covers every state, score and probability byte;
besides, the rerun's integer scores are checked against ``a + b``
computed here, the rows outside ROW_MASK against their previous bytes and
the token table against the model's updates.
"""

import numpy as np
import pyuvm

from env.nh_att_ext_test import NhAttExtTest, f32_bits
from model import nh_desc as D
from model import nh_vec_att as VA

CONFIGS = ("smallcell", "macrocell")
SEED_VEC_ATT = 0x7EA7
STRIDE = 0x80  # bytes between score rows (TP of 32 positions)


@pyuvm.test()
class TestVecAttOps(NhAttExtTest):
    """ATT_P1, ATT_FLAG, ATT_P2 and ATT_IMP through the RTL against the model."""

    SEED = SEED_VEC_ATT
    CYCLE_LIMIT = 600_000

    async def body(self):
        rng, cfg = self.rng, self.cfg
        await self.log_desc()
        job = 0xA0
        rows, cols = cfg.max_heads, 27
        si = rng.integers(-12000, 12000, (rows, STRIDE // 4))
        lo = rng.integers(0, 3000, (rows, STRIDE // 4))
        scores, low, state, pbuf = self.SA, self.SB, self.STATE, self.SC
        keep = sorted(rng.choice(cfg.max_tokens, cols, replace=False).tolist())
        scale = f32_bits(1.0 / 2500.0)
        mask = 0b1101 if rows >= 4 else 0b1
        rerun = 2
        cmds = [
            VA.att_vec(job, "att_p1", rows, 8, a=scores, a_stride=STRIDE, p=state, scale=scale,
                       row_mask=mask, init=True, fence=True),
            VA.att_vec(job, "att_p1", rows, cols - 8, a=scores + 32, a_stride=STRIDE, p=state,
                       scale=scale, row_mask=mask, fence=True),
        ]
        before_desc, before_mem = self.spad_out(job, 2, state, 8 * rows, fence=True)
        cmds.append(before_desc)
        cmds.append(VA.att_vec(job, "att_flag", rows, 1, p=state, scale=f32_bits(1.5),
                               row_mask=mask, fence=True))
        row_a = scores + rerun * STRIDE
        cmds += [
            VA.att_vec(job, "att_p1", 1, cols, a=row_a, a_stride=STRIDE, p=state + 8 * rerun,
                       scale=scale, row_mask=1, init=True, b=low, b_stride=STRIDE, c=row_a,
                       c_stride=STRIDE, fence=True),
            VA.att_vec(job, "att_p2", rows, cols, a=scores, a_stride=STRIDE, p=state,
                       scale=scale, row_mask=mask, c=pbuf, c_stride=32, fence=True),
            VA.att_vec(job, "att_imp", rows, cols, a=scores, a_stride=STRIDE, p=state,
                       scale=scale, row_mask=mask, fence=True),
            VA.att_vec(job, "att_imp", rows, cols, a=scores, a_stride=STRIDE, p=state,
                       scale=scale, row_mask=mask, b=self.slot_addr(2) + D.KL_HDR_BYTES,
                       klist=True, fence=True),
        ]
        fill = self.fill_random(32 * rows)
        inputs = [(scores, si.astype("<i4").tobytes()), (low, lo.astype("<i4").tobytes()),
                  (pbuf, bytes(fill)), (state, bytes(8 * rows)),
                  (self.slot_addr(2), D.keep_slot(keep))]
        outs = [(state, 8 * rows), (scores, rows * STRIDE), (pbuf, 32 * rows)]
        got, img, exp = await self.run_body(job, "ATT sub-operations", inputs, cmds, outs,
                                            image=True, clear=(cfg.max_tokens, rows),
                                            table=True)
        self.sb.expect(exp == D.ST_OK, f"model status {exp}, the job expects OK")
        # ATT_FLAG writes nothing: the state after it differs from the one
        # before it only in the rerun row.
        before = np.frombuffer(self.mem.read_bytes(before_mem, 8 * rows), np.uint8)
        after = got[state]
        for r in range(rows):
            if r == rerun:
                continue
            same = np.array_equal(before[8 * r:8 * r + 8], after[8 * r:8 * r + 8])
            self.sb.expect(same, f"state of row {r} changed after ATT_P1 (ATT_FLAG, ATT_P2 "
                           "and ATT_IMP write no state)")
        # The rerun stores a + b (INT32, wrapping) over its A row: A holds
        # the high-plane score 16*hi, B (row 0 of the low-score buffer, as
        # the sequencer's rerun reads it) the low-plane score lo.
        sc = np.frombuffer(got[scores].tobytes(), "<i4").reshape(rows, -1)
        want = (si[rerun, :cols] + lo[0, :cols]).astype(np.int64).astype("<i4")
        self.sb.expect(np.array_equal(sc[rerun, :cols], want),
                       "the rerun's stored integer scores are not a + b")
        self.sb.expect(np.array_equal(sc[rerun, cols:], si[rerun, cols:]),
                       "the rerun wrote past COLS")
        # Rows outside ROW_MASK keep their P buffer bytes.
        pb = got[pbuf].reshape(rows, 32)
        old = np.frombuffer(bytes(fill), np.uint8).reshape(rows, 32)
        for r in range(rows):
            if not mask >> r & 1:
                self.sb.expect(np.array_equal(pb[r], old[r]),
                               f"ATT_P2 wrote row {r} outside ROW_MASK")
        self.sb.expect(np.array_equal(pb[:, cols:], old[:, cols:]), "ATT_P2 wrote past COLS")
        tok = self.token_table(img)
        mod = self.token_table(self.model_img)
        self.sb.expect(np.array_equal(tok, mod), "token table differs from the model")
        self.sb.expect(bool(mod[:cols].any()) and bool(mod[keep].any()),
                       "the model's token updates are missing")
        self.logger.info(f"ATT sub-operations: {rows} rows of {cols} positions, "
                         f"{len(keep)} kept tokens")
