"""INT8 clip bounds of MATMUL outputs, against the model and onnxruntime.

The specification (Descriptors, jobs and numerics, section Numerics)
saturates r to the output range and then, with CLIP_EN, takes
min(max(r, CLIP_LO), CLIP_HI), the bounds in the output's signedness. So
equal bounds give that value everywhere, ReLU is CLIP_LO equal to the
output zero point, and inverted bounds (CLIP_LO above CLIP_HI) give CLIP_HI
for every value. Each command below is one set of bounds over the same kind
of operands: K-step 0 carries a row value d(m) (every difference from -128
to 127 in steps of about 8, and the ends) times e(n) = +-1, the later
K-steps contribute zero, and per column a multiplier near 1.0, 0.5 or -1.0
and a bias spread the results r over and beyond the whole output range, so
that every bound is met from both sides. Two commands with random operands
over the full ranges and random requantization parameters use inverted and
equal bounds. Results are compared with the model byte for byte over the
whole memory image and with the specification's formula applied to
onnxruntime's accumulators; the test counts from the same formula how many
results each bound decided and fails if a bound was not met from both sides.
The macrocell runs the command with inverted signed bounds only.
"""

import numpy as np
import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest

CONFIGS = ("smallcell", "macrocell")
SEED_REQUANT_CLIP = 0xC11F
INT32_MAX = (1 << 31) - 1
ROWS = sorted(set(list(range(-128, 128, 8)) + [-127, -1, 0, 1, 126, 127]))
K = 2
COLS = 12
# (name, OUT_SIGNED, OUT_ZP, (CLIP_LO, CLIP_HI)) in the output's signedness.
CLIPS = [
    ("signed equal at 5", True, 0, (5, 5)),
    ("signed equal at -128", True, 20, (-128, -128)),
    ("signed equal at 127", True, -20, (127, 127)),
    ("signed ReLU", True, -7, (-7, 127)),
    ("signed ReLU, zero point -128", True, -128, (-128, 127)),
    ("signed ReLU6-like", True, -100, (-100, 20)),
    ("signed full range", True, 3, (-128, 127)),
    ("signed inverted", True, 0, (10, -10)),
    ("signed inverted by one", True, 0, (1, 0)),
    ("signed inverted at the ends", True, 0, (127, -128)),
    ("unsigned equal at 0", False, 128, (0, 0)),
    ("unsigned equal at 255", False, 128, (255, 255)),
    ("unsigned equal at 200", False, 190, (200, 200)),
    ("unsigned ReLU", False, 0, (0, 255)),
    ("unsigned ReLU, zero point 128", False, 128, (128, 255)),
    ("unsigned ReLU6-like", False, 3, (3, 123)),
    ("unsigned inverted", False, 128, (200, 100)),
    ("unsigned inverted at the ends", False, 128, (255, 0)),
]
RANDOM_CLIPS = [("random, signed inverted", True, (40, -40)),
                ("random, unsigned equal", False, (77, 77))]


def clip_case(rng, cfg, out_signed, out_zp, clip):
    """A MATMUL whose acc(m,n) is ROWS[m] * e(n), with a multiplier near
    1.0, 0.5 or -1.0 (shift 0) and a bias per column."""
    b_signed = bool(rng.integers(0, 2))
    p = NhArrayCase.params("matmul", rng, cfg, m=len(ROWS), n=COLS, k=K, a_signed=True,
                           a_zp=0, b_signed=b_signed, out_fmt="int8", out_signed=out_signed,
                           out_zp=out_zp, bias=True, clip=clip)
    case = NhArrayCase("matmul", rng, p)
    lo, hi = (-128, 127) if b_signed else (0, 255)
    e = np.where(rng.integers(0, 2, size=COLS) == 1, 1, -1)
    b_zp = rng.integers(lo + 1, hi, size=COLS).astype(np.int64)
    a = rng.integers(-128, 128, size=(len(ROWS), K)).astype(np.int64)
    a[:, 0] = ROWS
    b = np.repeat(b_zp[None, :], K, axis=0)
    b[0, :] = b_zp + e
    case.a = a.astype(np.int8)
    case.b = b.astype(np.int8 if b_signed else np.uint8)
    case.b_zp = b_zp
    case.mult = rng.choice([INT32_MAX, 1 << 30, -INT32_MAX, INT32_MAX - 12345],
                           size=COLS).astype(np.int64)
    case.shift = np.zeros(COLS, dtype=np.int64)
    case.bias_v = rng.integers(-200, 201, size=COLS).astype(np.int64)
    case.bias_v[:3] = [-150, 0, 150]
    return case


def clip_tally(case):
    """(results below CLIP_LO, above CLIP_HI, between them) before the clip,
    from onnxruntime's accumulators and the specification's formula."""
    p = case.p
    v = case.onnx_int32().astype(np.int64)
    lo_sat, hi_sat = (-128, 127) if p["out_signed"] else (0, 255)
    clip_lo, clip_hi = p["clip"]
    below = above = between = 0
    for n in range(p["n"]):
        s = 31 + int(case.shift[n])
        for m in range(v.shape[0]):
            q = (int(v[m, n]) * int(case.mult[n]) + (1 << (s - 1))) >> s
            r = min(max(q + p["out_zp"], lo_sat), hi_sat)
            below += int(r < clip_lo)
            above += int(r > clip_hi)
            between += int(clip_lo <= r <= clip_hi)
    return below, above, between


@pyuvm.test()
class TestRequantClip(NhBaseTest):
    """Equal, ReLU, ReLU6-like, full-range and inverted clip bounds."""

    SEED = SEED_REQUANT_CLIP
    CYCLE_LIMIT = 600_000
    INIT_LIMIT = 40_000

    async def body(self):
        rng = self.rng
        cases = []
        clips, random_clips = CLIPS, RANDOM_CLIPS
        if self.cfg.name == "macrocell":
            # One command: inverted bounds.
            clips, random_clips = [c for c in CLIPS if c[0] == "signed inverted"], []
        for name, out_signed, out_zp, clip in clips:
            case = clip_case(rng, self.cfg, out_signed, out_zp, clip)
            case.name = name
            cases.append(case)
        for name, out_signed, clip in random_clips:
            p = NhArrayCase.params("matmul", rng, self.cfg, m=17, n=11, k=24, out_fmt="int8",
                                   out_signed=out_signed, clip=clip)
            case = NhArrayCase("matmul", rng, p)
            case.name = name
            cases.append(case)
        for case in cases:
            below, above, between = clip_tally(case)
            lo, hi = case.p["clip"]
            self.logger.info(f"{case.name}: bounds ({lo}, {hi}): {below} results below the "
                             f"lower bound, {above} above the upper, {between} between")
            rmin, rmax = (-128, 127) if case.p["out_signed"] else (0, 255)
            # A bound at the end of the output range cannot be passed (the
            # saturation comes first); every other bound, inverted ones
            # included, must be met from its outer side.
            self.sb.expect((below > 0 or lo == rmin) and (above > 0 or hi == rmax),
                           f"{case.name}: stimulus meets the bounds ({below} below the lower, "
                           f"{above} above the upper)")
            self.sb.expect(between > 0 or lo >= hi,
                           f"{case.name}: no result between the bounds")
        checked = await self.run_array_cases(cases)
        print(f"REQUANT CLIP: {self.cfg.name}: {len(cases)} commands, bounds checked against "
              "the model and the formula on onnxruntime's accumulators")
        self.logger.info(f"{len(cases)} matmuls, {checked} INT32 results checked")
