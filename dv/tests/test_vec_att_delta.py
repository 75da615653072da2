"""The vector unit's ATT_IMP with MANY and DELTA or STREAM (attention
sequencer page, "VEC sub-operations", MANY fields, and "Many queries
(prefill)": the sub-commands IMP(j) and TS) against the model.

DESC at log severity, so that every case's job runs. Each case is one job:
the exp and recip regions of the function table, INT32 scores ``[row][t]``,
a delta buffer of random FP32 words (with a guard word after it) and a
keep list brought in, IMP_CLEAR, ATT_P1 with ATT_INIT over the scores (the
rows' pass-1 state), then the ATT_IMP commands, then fenced copies of the
state, the delta buffer and its guard word and the importance-table image
to memory, so that the memory image comparison with the model covers
them. DELTA cases (no token update: the token table stays as IMP_CLEAR
left it, as the model has it):

* 4 rows, 13 positions (an odd COLS: the last word's upper half is +0),
  INIT_FROM 0;
* 3 rows, 12 positions, INIT_FROM 7, CAUSAL with QPOS 3, ROW_MASK 0b101;
* 4 rows, 16 positions, INIT_FROM 16 (every position from the buffer),
  CAUSAL with QPOS 0;
* 2 rows, 9 positions, INIT_FROM 20 (above COLS);
* ROW_MASK 0 (no row takes part: the buffer's words below INIT_FROM 3 kept,
  the rest +0), 6 positions;
* the sequencer's order for two kept heads of one block: IMP of the first
  head with INIT_FROM 0, IMP of the second (other scores and states) with
  INIT_FROM = COLS, then TS (STREAM over the buffer with ATT_KLIST).

STREAM cases (the token table image copied out after them):

* 13 positions, VALID 13, without ATT_KLIST, ROW_MASK 0 (the TS form);
* 12 positions, VALID 5, with ATT_KLIST (tokens with pairs ``2p``,
  ``2p + 1`` and lone tokens);
* 9 positions, VALID 9, with ATT_KLIST, ROW_MASK 1, after an IMP_ADD that
  makes the token scores nonzero;
* 4 positions, VALID 0 (every update +0), without ATT_KLIST.

Checks per case: the record's status is the model's and OK (the model
follows the page), the memory image (the copies above) equals the model's,
the guard word after the delta buffer kept its bytes, and the token table
equals the model's.
"""

import numpy as np
import pyuvm

from env.nh_att_ext_test import NhAttExtTest, f32_bits
from model import nh_desc as D
from model import nh_vec_att as VA

CONFIGS = ("smallcell", )
SEED_VEC_ATT_DELTA = 0x7EAD
STRIDE = 0x80  # bytes between score rows (32 positions)
SCORES2 = 0x1000  # the second head's scores
DELTA_BUF = 0x1800
STATE2_OFFSET = 0x80  # the second head's state, after the first's
SLOT = 2  # keep-list slot of the ATT_KLIST cases


@pyuvm.test()
class TestVecAttDelta(NhAttExtTest):
    """ATT_IMP with DELTA and STREAM through the RTL against the model."""

    SEED = SEED_VEC_ATT_DELTA
    CYCLE_LIMIT = 1_500_000

    async def body(self):
        await self.log_desc()
        self.scale = f32_bits(1.0 / 2500.0)
        self.failed = []
        job = 0xB0
        rows_max = self.cfg.max_heads
        for what, rows, cols, init_from, mask, causal, qpos in (
                ("DELTA, INIT_FROM 0, odd COLS", rows_max, 13, 0, 0xF, False, 0),
                ("DELTA, INIT_FROM 7, CAUSAL QPOS 3, ROW_MASK 0b101", 3, 12, 7, 0b101, True, 3),
                ("DELTA, INIT_FROM = COLS, CAUSAL QPOS 0", rows_max, 16, 16, 0xF, True, 0),
                ("DELTA, INIT_FROM above COLS", 2, 9, 20, 0x3, False, 0),
                ("DELTA, no row taking part", rows_max, 6, 3, 0x0, False, 0)):
            await self.delta_case(job, what, rows, cols, init_from, mask, causal, qpos)
            job += 1
        await self.two_heads_case(job, "DELTA of two heads, then TS")
        job += 1
        for what, cols, valid, klist, mask, add in (
                ("STREAM, no ATT_KLIST, VALID = COLS, ROW_MASK 0", 13, 13, False, 0, False),
                ("STREAM, ATT_KLIST, VALID 5 of 12", 12, 5, True, 0, False),
                ("STREAM, ATT_KLIST, ROW_MASK 1, after IMP_ADD", 9, 9, True, 1, True),
                ("STREAM, VALID 0", 4, 0, False, 0, False)):
            await self.stream_case(job, what, cols, valid, klist, mask, add)
            job += 1
        self.logger.info(f"cases that failed: {self.failed or 'none'}")

    # ------------------------------------------------------------ inputs
    def scores(self, rows):
        return self.rng.integers(-12000, 12000, (rows, STRIDE // 4)).astype("<i4")

    def keep_list(self, cols):
        """Ascending tokens with aligned pairs (2p, 2p + 1) and lone tokens."""
        rng, out, tok = self.rng, [], int(self.rng.integers(0, 4))
        while len(out) < cols:
            if tok % 2 == 0 and rng.random() < 0.5 and len(out) + 2 <= cols:
                out += [tok, tok + 1]
                tok += 2
            else:
                out.append(tok)
                tok += 1
            tok += int(rng.integers(0, 3))
        if out[-1] >= self.cfg.max_tokens:
            raise ValueError("the keep list does not fit the token table")
        return out

    def delta_words(self, cols):
        """Delta buffer words written for COLS positions, plus the guard."""
        return 2 * -(-cols // 2) + 2

    def p1(self, job, rows, cols, scores, state):
        return VA.att_vec(job, "att_p1", rows, cols, a=scores, a_stride=STRIDE, p=state,
                          scale=self.scale, row_mask=(1 << rows) - 1, init=True, fence=True)

    def imp_delta(self, job, rows, cols, scores, state, mask, init_from, causal=False, qpos=0):
        return VA.att_vec(job, "att_imp", rows, cols, a=scores, a_stride=STRIDE, p=state,
                          scale=self.scale, row_mask=mask, many=True, causal=causal, qpos=qpos,
                          delta=DELTA_BUF, init_from=init_from, fence=True)

    def stream(self, job, cols, valid, klist, mask=0, a=DELTA_BUF):
        b = self.slot_addr(SLOT) + D.KL_HDR_BYTES if klist else None
        return VA.att_vec(job, "att_imp", 1, cols, a=a, a_stride=0, p=0, scale=0,
                          row_mask=mask, many=True, stream=True, valid=valid, b=b,
                          klist=klist, fence=True)

    # ------------------------------------------------------------ cases
    async def run_case(self, job, what, inputs, cmds, outs, clear_rows):
        """One case's job; returns the copies (see ``run_body``). The memory
        image comparison covers every case so far; the case's own result
        (its record, its copies, the token table) is also compared with the
        model's alone, so that the log names the cases that differ."""
        got, img, exp = await self.run_body(job, what, inputs, cmds, outs, image=True,
                                            clear=(self.cfg.max_tokens, clear_rows),
                                            table=True)
        self.sb.expect(exp == D.ST_OK, f"{what}: model status {exp}, the case expects OK")
        rec = self.builder.records[-1][0]
        status = int.from_bytes(self.mem.read_bytes(rec + 4, 4), "little")
        tok, mod = self.token_table(img), self.token_table(self.model_img)
        same = {addr: np.array_equal(got[addr], self.model_out[addr]) for addr in got}
        ok = status == exp and np.array_equal(tok, mod) and all(same.values())
        self.sb.expect(np.array_equal(tok, mod), f"{what}: token table differs from the model "
                       f"at tokens {np.flatnonzero(tok != mod).tolist()[:8]}")
        for addr, equal in same.items():
            words = got[addr].view("<u4")
            exp_words = self.model_out[addr].view("<u4")
            bad = np.flatnonzero(words != exp_words).tolist()
            self.sb.expect(equal, f"{what}: the copy of scratchpad {addr:#x} differs from the "
                           f"model's in words {bad}: "
                           f"{[(i, hex(words[i]), hex(exp_words[i])) for i in bad[:8]]} "
                           "(word, design, model)")
        if not ok:
            self.failed.append(f"{what} (record status {status})")
        return got, mod

    async def delta_case(self, job, what, rows, cols, init_from, mask, causal, qpos):
        state = self.STATE
        si = self.scores(rows)
        words = self.delta_words(cols)
        old = self.rng.uniform(0.0, 3.0, words).astype("<f4")
        inputs = [(self.SA, si.tobytes()), (DELTA_BUF, old.tobytes()),
                  (state, bytes(8 * rows))]
        cmds = [self.p1(job, rows, cols, self.SA, state),
                self.imp_delta(job, rows, cols, self.SA, state, mask, init_from, causal, qpos)]
        outs = [(state, 8 * rows), (DELTA_BUF, 4 * words)]
        got, mod = await self.run_case(job, what, inputs, cmds, outs, rows)
        buf = got[DELTA_BUF].view("<u4")
        self.sb.expect(np.array_equal(buf[-2:], old.view("<u4")[-2:]),
                       f"{what}: the words after the delta buffer were written")
        self.sb.expect(not mod.any(), f"{what}: the model updated the token table")
        self.logger.info(f"{what}: delta words {[hex(x) for x in buf[:4]]} ...")

    async def two_heads_case(self, job, what):
        rows, cols = self.cfg.max_heads, 10
        state1, state2 = self.STATE, self.STATE + STATE2_OFFSET
        si1, si2 = self.scores(rows), self.scores(rows)
        words = self.delta_words(cols)
        old = self.rng.uniform(0.0, 3.0, words).astype("<f4")
        keep = self.keep_list(cols)
        inputs = [(self.SA, si1.tobytes()), (SCORES2, si2.tobytes()),
                  (DELTA_BUF, old.tobytes()), (state1, bytes(8 * rows)),
                  (state2, bytes(8 * rows)), (self.slot_addr(SLOT), D.keep_slot(keep))]
        full = (1 << rows) - 1
        cmds = [self.p1(job, rows, cols, self.SA, state1),
                self.p1(job, rows, cols, SCORES2, state2),
                self.imp_delta(job, rows, cols, self.SA, state1, full, 0, True, 2),
                self.imp_delta(job, rows, cols, SCORES2, state2, full, cols, True, 2),
                self.stream(job, cols, cols, True)]
        outs = [(DELTA_BUF, 4 * words)]
        _, mod = await self.run_case(job, what, inputs, cmds, outs, rows)
        self.sb.expect(bool(mod[keep].any()), f"{what}: the model's token updates are missing")

    async def stream_case(self, job, what, cols, valid, klist, mask, add):
        values = self.rng.uniform(0.0, 2.0, cols).astype("<f4")
        keep = self.keep_list(cols) if klist else []
        inputs = [(DELTA_BUF, values.tobytes())]
        if klist:
            inputs.append((self.slot_addr(SLOT), D.keep_slot(keep)))
        cmds = []
        if add:
            start = self.rng.uniform(0.0, 1.0, self.cfg.max_tokens).astype("<f4")
            inputs.append((self.vec_addr, start.tobytes()))
            cmds.append(D.imp_add(job, self.vec_addr, 0, self.cfg.max_tokens, fence=True))
        cmds.append(self.stream(job, cols, valid, klist, mask))
        _, mod = await self.run_case(job, what, inputs, cmds, [], self.cfg.max_heads)
        tokens = keep if klist else list(range(cols))
        if valid:
            self.sb.expect(bool(mod[tokens[:valid]].any()),
                           f"{what}: the model's token updates are missing")
