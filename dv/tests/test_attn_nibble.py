"""Progressive precision of single-query ATTN (NIBBLE) against the model.

The keys are stored as a high and a low nibble plane (``k = 16*k_hi +
k_lo``). Three thresholds: L_THR = +inf flags no row (scores from the high
plane only, no low-plane read), L_THR between the rows' high-plane
normalizers flags some (chosen from the model's pass-1 state of that
case), L_THR = 0.5 flags every row (a normalizer is at least 1). For each,
the model's flags are checked to be none, some or all, O and the table
image are compared with the model, and the AR record is checked against
the flags: the low plane of a head is read only when one of its rows is
flagged, and then only the kept tokens' bytes of that head. DESC faults log
only, so that every job runs whatever its status.
"""

import numpy as np
import pyuvm

from env.nh_attn_test import NhAttnTest, f32_bits
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_ATTN_NIBBLE = 0x9B1E


@pyuvm.test()
class TestAttnNibble(NhAttnTest):
    """NIBBLE with thresholds that flag none, some and all rows."""

    SEED = SEED_ATTN_NIBBLE
    CYCLE_LIMIT = 600_000

    async def body(self):
        rng, cfg = self.rng, self.cfg
        await self.load_table()
        await self.log_desc()
        job = 0x30
        for n, mode in enumerate(("none", "some", "all", "some")):
            h = cfg.max_heads
            dim = 16 if n % 2 else 32
            t = int(rng.integers(12, 40))
            tokens = (sorted(int(i) for i in rng.choice(t, t // 2 + 1, replace=False))
                      if n >= 2 else None)
            # Scores spread per head, so that the rows' normalizers differ.
            c = self.random_case(h, dim, t, tokens=tokens, nibble=True, imp=n == 1,
                                 head_mask=0b1101 if n == 3 else None,
                                 scale=float(np.float32(1.0 / (np.sqrt(dim) * 300.0))),
                                 q_zp=int(rng.integers(-3, 4)), out_fmt="int8")
            for x in range(h):
                c.q[0, x] = c.q[0, x] // (1 + 3 * x)
            if mode == "none":
                c.l_thr = 0x7F800000
            elif mode == "all":
                c.l_thr = f32_bits(0.5)
            else:
                l_rows = np.sort(self.pass1_l(c))
                self.sb.expect(l_rows[0] < l_rows[-1], f"case {n}: equal normalizers")
                mid = len(l_rows) // 2
                c.l_thr = f32_bits((float(l_rows[mid - 1]) + float(l_rows[mid])) / 2)
            self.place(c)
            body = []
            if c.imp:
                body.append(D.imp_clear(job, t, h, 0))
            body += self.attn_descs(job, c, slot=1)
            body += self.outputs_out(job, c)
            first_ar = len(self.mem.rd_log)
            what = f"job {job:#x}: NIBBLE, threshold flags {mode}"
            self.logger.info(what)
            ok = await self.run_attn_job(job, body, what)
            res = self.attn_result()
            flags = None if res is None else res.flags.reshape(-1)
            want = {"none": lambda f: not f.any(), "all": lambda f: f.all(),
                    "some": lambda f: f.any() and not f.all()}[mode]
            self.sb.expect(flags is not None and bool(want(flags)),
                           f"{what}: the model's flags {flags} are not '{mode}'")
            if ok and flags is not None:
                self.check_low_plane_reads(what, c, self.mem.rd_log[first_ar:], res)
            if self.halted:
                break
            job += 1

    def check_low_plane_reads(self, what, c, bursts, res):
        """Low-plane bytes read only for heads with a flagged row, and every
        kept token of such a head read."""
        beat = self.cfg.beat_bytes
        half = c.dim // 2
        heads = [x for x in range(c.h) if c.head_mask is None or c.head_mask >> x & 1]
        flagged = {heads[i] for i in range(len(heads)) if res.flags[i].any()}
        tokens = range(c.t) if c.tokens is None else c.tokens
        wanted = {}
        for x in flagged:
            for t in tokens:
                a = c.klo_mem + t * c.k_ts + x * half
                wanted[(x, t)] = (a - a % beat, a + half)
        lo, hi = c.klo_mem, c.klo_mem + c.t * c.k_ts
        seen = set()
        for b in bursts:
            b_lo = b["addr"] - b["addr"] % beat
            b_hi = b_lo + b["beats"] * beat
            if b_hi <= lo or b_lo >= hi:
                continue
            hit = [key for key, (w_lo, w_hi) in wanted.items() if w_lo < b_hi and b_lo < w_hi]
            self.sb.expect(bool(hit), f"{what}: low-plane burst at {b['addr']:#x} reads no "
                           "kept token of a flagged head")
            seen.update(hit)
        self.sb.expect(len(seen) == len(wanted), f"{what}: {len(wanted) - len(seen)} low-plane "
                       "rows of flagged heads were not read")
