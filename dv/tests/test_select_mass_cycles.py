"""Probability-mass SELECT cycles (macrocell): 4,096 random scores.

Eight score sets, each drawn from its own named seed (six uniform in
[0, 1), two as the square of an exponential variate), are loaded with
IMP_ADD after an IMP_CLEAR; a MASS select with a random P between 0.5 and
0.95 and the cap K = 65,535 follows (n* <= K: the value-threshold final
pass), then the tables are cleared and the same vector added again and a MASS select with
the same P and K = 256 runs (n* > K for these sets: the top-k search after
the histogram). Both slots are copied to memory and checked against the
model's probability-mass rule; the memory image against the model. The
cycles from each SELECT's issue handshake to its completion pulse are
taken from the engine port of the top level and printed, per path, with
the average, against the 2,000 cycles of the top-k target (the
requirements set no target for a mass select, so no cycle bound is
asserted). The engine watchdog runs with WDOG_LIMIT = 4,096 (above the
whole top-k target, so no pass may go that long without progress) at its
default severity: a WATCHDOG event differs from the model's fault record
and fails the test, as does the test's cycle watchdog.

The sets run as two parts (env.nh_parts), four sets each, every part in a
simulator process of its own; ``combine`` prints the result lines from all
parts; a part that fails or is missing fails the test.
"""

import numpy as np
import pyuvm

from env import nh_parts
from env.nh_mem_config import NhMemConfig
from env.nh_select_test import NhSelectTest
from model import nh_desc as D
from model import nh_imp_model

CONFIG = "macrocell"
TIMEOUT_S = 3600
SEED_SEL_MASS_CYCLES = 0xC7C1
SETS = 8
TOKENS = 4096
CAP = 256
TOPK_TARGET = 2000
WDOG = 4096
PART_SETS = {"sets0-3": (0, 4), "sets4-7": (4, 4)}
PARTS = tuple(PART_SETS)


def combine(figures):
    """Print the cycles of every set (threshold path and capped path) with
    their averages; returns the failures (a set not measured)."""
    rows = {}
    for part in PARTS:
        for n, p, n_star, c_thr, c_cap in figures[part]["sets"]:
            rows[int(n)] = (p, n_star, c_thr, c_cap)
    failures = []
    if sorted(rows) != list(range(SETS)):
        failures.append(f"{len(rows)} of {SETS} sets measured")
    thr = [r[2] for _, r in sorted(rows.items()) if r[2] is not None]
    cap = [r[3] for _, r in sorted(rows.items()) if r[3] is not None]
    if len(thr) != len(rows) or len(cap) != len(rows):
        failures.append("a select's cycles were not measured")

    def avg(xs):
        return sum(xs) / len(xs) if xs else float("nan")

    print(f"MASS CYCLES: {TOKENS} random scores, {len(thr)} sets, MASS select with K = 65535 "
          f"(n* <= K): average {avg(thr):.0f} cycles from SELECT issue to completion (min "
          f"{min(thr, default=0)}, max {max(thr, default=0)}); with K = {CAP} (n* > K): "
          f"average {avg(cap):.0f} (min {min(cap, default=0)}, max {max(cap, default=0)}); "
          f"no target (the top-k target is {TOPK_TARGET})")
    print(f"MASS CYCLES per set (set, P, n*, cycles K=65535, cycles K={CAP}): "
          + "; ".join(f"{n} {r[0]} {r[1]} {r[2]} {r[3]}" for n, r in sorted(rows.items())))
    return failures


@pyuvm.test()
class TestSelectMassCycles(NhSelectTest):
    """MASS select of 4,096 scores: cycles printed, result checked."""

    SEED = SEED_SEL_MASS_CYCLES
    CYCLE_LIMIT = 2_000_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet()

    def score_set(self, n):
        rng = np.random.default_rng([SEED_SEL_MASS_CYCLES, n])
        if n >= 6:
            v = rng.exponential(1.0, TOKENS) ** 2
        else:
            v = rng.random(TOKENS)
        p = int(rng.integers(32768, 62259))
        return v.astype(np.float32).view(np.uint32).copy(), p

    async def one_set(self, n):
        bits, p = self.score_set(n)
        job = 0x10 + n
        body = [D.imp_clear(job, TOKENS, 1, 0), self.f32_in(job, 0, bits, 0x0000), D.fence(job),
                D.imp_add(job, 0x0000, 0, TOKENS), D.select_mass(job, 0, 65535, p),
                D.imp_clear(job, TOKENS, 1, 0), D.imp_add(job, 0x0000, 0, TOKENS),
                D.select_mass(job, 1, CAP, p)]
        outs = []
        for slot in range(2):
            desc, addr = self.slot_out(job, 1 + slot, slot, fence=True)
            body.append(desc)
            outs.append(addr)
        self.engines.clear()
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, f"set {n}: the job halted its ring")
        cand = np.ones(TOKENS, bool)
        tr = nh_imp_model.mass_trace(bits, cand, 65535, p)
        for slot, k in enumerate((65535, CAP)):
            kept = nh_imp_model.mass_select(bits, cand, k, p).tolist()
            self.expect_slot(outs[slot], kept, 1, f"set {n} (P={p}, K={k}, n*={tr.n_star})")
        self.sb.expect(tr.n_star > CAP, f"set {n}: n* = {tr.n_star} is not above {CAP}: the "
                       f"capped select does not take the top-k path")
        spans = [(i, c) for i, c, op, st in self.engines.spans(D.ENG_SELECT)
                 if op == D.OP_SELECT]
        self.sb.expect(len(spans) == 2, f"set {n}: {len(spans)} SELECT spans seen")
        cyc = [c - i for i, c in spans] + [None, None]
        self.logger.info(f"set {n}: P={p} n*={tr.n_star} b*={tr.b_star}: {cyc[0]} cycles "
                         f"(K=65535), {cyc[1]} cycles (K={CAP})")
        return [n, p, tr.n_star, cyc[0], cyc[1]]

    async def body(self):
        await self.reg_wr(D.REG_WDOG_LIMIT, WDOG)
        figures = {}
        for part in nh_parts.selected(PARTS):
            first, count = PART_SETS[part]
            sets = [await self.one_set(n) for n in range(first, first + count)]
            self.check_all(f"memory after the sets of part {part}")
            figures[part] = dict(sets=sets)
        wd = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_WATCHDOG)
        self.sb.expect(wd & 0xFFFF == 0, f"{wd & 0xFFFF} WATCHDOG events")
        nh_parts.finish(self, figures, combine)
