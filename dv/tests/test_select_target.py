"""Top-k target (macrocell): top-512 of 4,096 uniformly random non-negative
FP32 scores in at most 2,000 cycles on average from the SELECT's issue to
its completion.

Sixteen score sets, each drawn from its own named seed, as uniform values
in [0, 1) and (every fourth set) as uniform bit patterns of non-negative
finite floats, are loaded with IMP_ADD after an IMP_CLEAR; a SELECT of
k = 512 follows in the same job and the slot is copied to memory. The
cycles from the SELECT's issue handshake to its completion pulse are taken
from the engine port of the top level. The average over the sixteen sets
is printed and must be at most 2,000. Six adversarial sets (all equal, two
values, sorted, reverse sorted, four values with the 512th inside a run,
many ties just below the 512th) are run the same way and their cycles and
the worst case are printed (the specification states no bound for them).
Every slot is checked against the rank rule computed here and the memory
image against the model.

The sets run as the module's parts (env.nh_parts), four random sets or
three adversarial sets each, every part in a simulator process of its own
after its own reset; each set keeps its seed and job id. ``combine``
averages the cycles of the sixteen random sets over all parts and prints
the two result lines; a part that fails or is missing fails the test.
"""

import numpy as np
import pyuvm

from env import nh_parts
from env.nh_mem_config import NhMemConfig
from env.nh_select_test import NhSelectTest, rank_select
from model import nh_desc as D

CONFIG = "macrocell"
TIMEOUT_S = 3600
SEED_SEL_TARGET = 0x7A12
SETS = 16
TOKENS = 4096
K = 512
TARGET_CYCLES = 2000
ADVERSARIAL = 6
# Part name: (first random set, random sets, first adversarial set,
# adversarial sets).
PART_SETS = {
    "random0-3": (0, 4, 0, 0),
    "random4-7": (4, 4, 0, 0),
    "random8-11": (8, 4, 0, 0),
    "random12-15": (12, 4, 0, 0),
    "adversarial0-2": (0, 0, 0, 3),
    "adversarial3-5": (0, 0, 3, 3),
}
PARTS = tuple(PART_SETS)


def combine(figures):
    """Average of the sixteen random sets' cycles over every part, the
    adversarial sets' cycles and their worst; prints both result lines and
    returns the failures."""
    cycles = {}
    adv = {}
    for part in PARTS:
        for n, c in figures[part]["random"]:
            cycles[int(n)] = c
        for m, name, c in figures[part]["adversarial"]:
            adv[int(m)] = (name, c)
    measured = [cycles[n] for n in sorted(cycles) if cycles[n] is not None]
    avg = sum(measured) / len(measured) if measured else float("inf")
    adv_list = [adv[m] for m in sorted(adv)]
    worst = max(((name, c) for name, c in adv_list if c is not None),
                key=lambda x: x[1], default=(None, -1))
    print(f"TOPK TARGET: top-{K} of {TOKENS}, {len(measured)} random sets, average "
          f"{avg:.0f} cycles from SELECT issue to completion (min {min(measured or [0])}, "
          f"max {max(measured or [0])}; target at most {TARGET_CYCLES})")
    print(f"TOPK ADVERSARIAL: {adv_list}; worst {worst[0]} with {worst[1]} cycles")
    failures = []
    if len(measured) != SETS or sorted(cycles) != list(range(SETS)):
        failures.append(f"{len(measured)} of {SETS} selects measured")
    if len(adv) != ADVERSARIAL:
        failures.append(f"{len(adv)} of {ADVERSARIAL} adversarial sets run")
    if not avg <= TARGET_CYCLES:
        failures.append(f"average select {avg:.0f} cycles above {TARGET_CYCLES}")
    return failures


@pyuvm.test()
class TestSelectTarget(NhSelectTest):
    """Top-512 of 4,096: average select cycles."""

    SEED = SEED_SEL_TARGET
    CYCLE_LIMIT = 2_000_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet()

    def random_set(self, n):
        rng = np.random.default_rng([SEED_SEL_TARGET, n])
        if n % 4 == 3:
            bits = rng.integers(0, 0x7F800000, TOKENS).astype(np.uint32)
            return bits
        return rng.random(TOKENS).astype(np.float32).view(np.uint32).copy()

    def adversarial_sets(self):
        rng = np.random.default_rng([SEED_SEL_TARGET, 99])
        up = ((np.arange(TOKENS) + 1) / TOKENS).astype(np.float32)
        four = np.array([0.25, 0.5, 0.75, 1.0], np.float32)[rng.integers(0, 4, TOKENS)]
        below = np.where(np.arange(TOKENS) < K - 1, 2.0, 1.0).astype(np.float32)
        rng.shuffle(below)
        return [
            ("all equal", np.full(TOKENS, 0.5, np.float32)),
            ("two values", np.where(rng.random(TOKENS) < 0.5, 1.0, 2.0).astype(np.float32)),
            ("sorted ascending", up),
            ("sorted descending", up[::-1].copy()),
            ("four values", four),
            ("511 above, the rest tied", below),
        ]

    async def one_select(self, job, bits, what):
        bits = np.asarray(bits).view(np.uint32)
        body = [D.imp_clear(job, TOKENS, 1, 0),
                self.f32_in(job, 0, bits, 0x0000),
                D.fence(job),
                D.imp_add(job, 0x0000, 0, TOKENS),
                D.select(job, 0, K)]
        desc, addr = self.slot_out(job, 1, 0, K, fence=True)
        body.append(desc)
        self.engines.clear()
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: the job halted its ring")
        self.expect_slot(addr, rank_select(bits, [True] * TOKENS, K), 1, what)
        spans = [(i, c) for i, c, op, st in self.engines.spans(D.ENG_SELECT)
                 if op == D.OP_SELECT]
        self.sb.expect(len(spans) == 1, f"{what}: {len(spans)} SELECT spans seen")
        return spans[0][1] - spans[0][0] if spans else None

    async def body(self):
        figures = {}
        sets = self.adversarial_sets()
        for part in nh_parts.selected(PARTS):
            first, count, adv_first, adv_count = PART_SETS[part]
            random = []
            for n in range(first, first + count):
                c = await self.one_select(0x10 + n, self.random_set(n), f"random set {n}")
                random.append((n, c))
                self.logger.info(f"random set {n}: {c} cycles")
            adversarial = []
            for m in range(adv_first, adv_first + adv_count):
                name, values = sets[m]
                c = await self.one_select(0x40 + m, values, name)
                adversarial.append((m, name, c))
            self.check_all(f"memory after the sets of part {part}")
            figures[part] = dict(random=random, adversarial=adversarial)
        nh_parts.finish(self, figures, combine)
