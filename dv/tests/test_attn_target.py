"""The single-query attention target (macrocell): 2,048 tokens, 16 heads of
dimension 64, INT8 keys, 100-cycle memory latency; a keep list of 1,024
random tokens against the dense run of the same command.

Both runs are one ATTN job each (after a job that loads the function
table); their cycles are the ATTN command's issue to completion on the
engine ports, their AXI read bytes the beats of every read burst between
those two cycles. Targets (requirements, "Targets"): the keep-list run reads
at most 52% of the dense run's bytes in at most 60% of its cycles. The
dense run's read-bus occupancy (R beats over its cycles) is reported (the
attention sequencer page expects at least 80%). O of both runs is compared
with the model (DESC faults log only, so that both runs happen whatever
the first one's status; a run whose record is not OK is not measured).

The two runs are the module's parts ``dense`` and ``pruned`` (env.nh_parts):
the runner runs each in a simulator process of its own, from the same seed
and so on the same operands, placement and keep list, each after its own
reset and function-table load; ``combine`` compares the pruned run's
figures with the dense run's and prints one line "ATTN TARGET ...". A part
that fails or is missing fails the test.
"""

import dataclasses

import numpy as np
import pyuvm

from env import nh_parts
from env.nh_attn_test import NhAttnTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIG = "macrocell"
TIMEOUT_S = 3600
SEED_ATTN_TARGET = 0xA7A6
TOKENS, HEADS, DIM, KEPT = 2048, 16, 64, 1024
BYTES_LIMIT = 0.52
CYCLES_LIMIT = 0.60
PARTS = ("dense", "pruned")


def combine(figures):
    """The target's comparison of the pruned run with the dense run; prints
    the result line and returns the failures."""
    dense, pruned = figures["dense"], figures["pruned"]
    c0, r0, beats0 = dense["cycles"], dense["read_bytes"], dense["r_beats"]
    c1, r1 = pruned["cycles"], pruned["read_bytes"]
    occupancy = beats0 / c0 if c0 else float("nan")
    cyc = c1 / c0 if c0 else float("inf")
    byt = r1 / r0 if r0 else float("inf")
    print(f"ATTN TARGET: {TOKENS} tokens, {HEADS} heads, D {DIM}, latency 100: dense "
          f"{c0} cycles, {r0} read bytes, read-bus occupancy {occupancy:.3f}; keep list of "
          f"{KEPT}: {c1} cycles ({cyc:.3f} of dense, limit {CYCLES_LIMIT}), {r1} read "
          f"bytes ({byt:.3f}, limit {BYTES_LIMIT})")
    failures = []
    if not byt <= BYTES_LIMIT:
        failures.append(f"read bytes {byt:.3f} of dense, above {BYTES_LIMIT}")
    if not cyc <= CYCLES_LIMIT:
        failures.append(f"cycles {cyc:.3f} of dense, above {CYCLES_LIMIT}")
    if not np.isfinite(occupancy):
        failures.append("no dense read-bus occupancy")
    return failures


@pyuvm.test()
class TestAttnTarget(NhAttnTest):
    """Single-query attention: keep list of half the tokens against dense."""

    SEED = SEED_ATTN_TARGET
    CYCLE_LIMIT = 4_000_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet(rd_lat=(100, 100), wr_lat=(10, 10))

    async def run_once(self, job, c, what):
        """(cycles, read bytes, R beats) of one ATTN job, or None."""
        body = self.attn_descs(job, c, slot=0) + self.outputs_out(job, c)
        first_rd = len(self.mem.rd_log)
        self.engines.clear()
        ok = await self.run_attn_job(job, body, what)
        spans = self.engines.spans(D.ENG_ATTN)
        if not ok or not spans:
            self.sb.expect(bool(spans), f"{what}: no ATTN completion on the engine ports")
            return None
        issue, done, _, status = spans[-1]
        bursts = [b for b in self.mem.rd_log[first_rd:] if issue <= b["ar_cycle"] <= done]
        beats = sum(b["beats"] for b in bursts)
        return done - issue, beats * self.cfg.beat_bytes, beats

    async def body(self):
        await self.load_table()
        await self.log_desc()
        rng = self.rng
        dense = self.place(self.random_case(HEADS, DIM, TOKENS))
        kept = sorted(int(i) for i in rng.choice(TOKENS, KEPT, replace=False))
        # The same operands and placement with the keep list (its work area
        # is smaller than the dense one, which holds it).
        sparse = dataclasses.replace(dense, tokens=kept)
        runs = {"dense": (0x11, dense, "the dense run"),
                "pruned": (0x12, sparse, "the keep-list run")}
        figures = {}
        for part in nh_parts.selected(PARTS):
            job, case, what = runs[part]
            res = await self.run_once(job, case, what)
            figures[part] = None if res is None else dict(
                cycles=res[0], read_bytes=res[1], r_beats=res[2])
            if res is None:
                print(f"ATTN TARGET: {part} run not measured (it failed)")
        nh_parts.finish(self, figures, combine)
