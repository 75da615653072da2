"""INT8 requantization and INT32 bias edges of MATMUL, against the model and
onnxruntime.

Every value of the shift byte (0 to 255, one per column of a 256-column
MATMUL; the specification gives 0..31 and the vector unit's page defines a
larger byte as the same formula with that shift), multipliers of both signs
with -2^31, -2^31 + 1, -1, 0, 1, 2^30 and 2^31 - 1 among them, output zero
points at both ends of both signednesses, exact rounding ties of both signs
(the ideal value v * mult / 2^(31 + shift) exactly halfway between two
integers) with their neighbors one step of v away, saturation at both ends,
and biases at the ends of the INT32 range whose sum with the accumulator
wraps, on INT8 and INT32 outputs.

The structured commands have K-step 0 carry a chosen row value d(m): a(m,0)
- A_ZP = d(m) and b(0,n) - zb(n) = e(n) = +-1, while every later K-step has
b(k,n) = zb(n) (random A there), so acc(m,n) = d(m) e(n) and the bias places
v(m,n) = bias(n) + d(m) e(n) on a chosen tie. Random-operand commands with
extreme multipliers and biases complete the set. Results are compared with
the model byte for byte over the whole memory image, INT32 results with
onnxruntime's MatMulInteger plus bias bit for bit and INT8 results with the
requantization formula applied to onnxruntime's accumulators. The macrocell
runs the first two shift sweeps and the INT32 bias command only. The test also
counts, from onnxruntime's accumulators, the ties it reached inside the
output range and the saturated results, and fails if the stimulus missed one
of its classes.
"""

import numpy as np
import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest

CONFIGS = ("smallcell", "macrocell")
SEED_REQUANT_EDGES = 0x5EC1
INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1
# Row values d(m) of the structured commands: the tie itself, one and two
# steps either side, and the ends of the 8-bit difference range.
ROW_VALUES = [0, 1, -1, 2, -2, 127, -128, 3, -3, 64, -64, 100]
EXTREME_MULTS = [INT32_MIN, INT32_MIN + 1, -(1 << 30), -1, 0, 1, 1 << 30, INT32_MAX]
EXTREME_BIASES = [INT32_MIN, INT32_MIN + 1, -129, -1, 0, 1, 128, INT32_MAX - 1, INT32_MAX]
# (OUT_SIGNED, OUT_ZP) of the INT8 shift sweeps.
OUT_CONFIGS = [(True, 0), (True, -128), (True, 127), (False, 0), (False, 255), (False, 128)]
SWEEP_COLS = 256
# Sweeps whose columns take every shift value once; the others draw shifts.
FULL_SWEEPS = (0, 3)
STRUCT_K = 3


def _bitlen(value):
    return int(abs(int(value))).bit_length()


def tie_params(rng, shift, sign):
    """(mult, v) whose exact product p = v * mult is an odd multiple of
    2^(30 + shift), so that p / 2^(31 + shift) lies exactly halfway between
    two integers, with the sign ``sign`` and a magnitude below about 300; or
    None when no int32 pair reaches such a tie at this shift."""
    s = 31 + shift
    for _ in range(64):
        odd = int(rng.choice([1, 1, 3, 5, 7, 9, 15, 17, 25, 63]))
        y2 = 2 * int(rng.integers(0, max(1, 300 // odd) // 2 + 1)) + 1
        j_max = 31 - _bitlen(odd) if odd > 1 else 30
        # v = +-y2 * 2^(s-1-j) must stay 256 below the int32 limits, so that
        # the row values d(m) do not wrap it.
        j_min = s - 1 - ((INT32_MAX - 256) // y2).bit_length() + 1
        j_min = max(j_min, 0)
        j_max = min(j_max, s - 1)
        if j_min > j_max:
            continue
        j = int(rng.integers(j_min, j_max + 1))
        m_sign = 1 if rng.integers(0, 2) else -1
        mult = m_sign * odd * (1 << j)
        v = sign * m_sign * y2 * (1 << (s - 1 - j))
        if INT32_MIN + 256 <= v <= INT32_MAX - 256:
            return mult, v
    # Few pairs remain at the shifts 30 to 32; only -2^31 reaches 31 and 32.
    if shift == 30:
        return INT32_MIN, -sign * (1 << 29)
    if shift == 31:
        return INT32_MIN, -sign * (1 << 30)
    if shift == 32 and sign > 0:
        return INT32_MIN, INT32_MIN
    return None


def structured_case(rng, cfg, out_fmt, out_signed, out_zp, cols, rows=ROW_VALUES, k=STRUCT_K):
    """A MATMUL whose acc(m,n) is rows[m] * e(n); ``cols`` lists (bias,
    mult, shift) per column. A is signed with A_ZP = 0 (so a(m,0) = d(m));
    B's signedness, B zero points, e(n) and the layouts are drawn."""
    n = len(cols)
    b_signed = bool(rng.integers(0, 2))
    p = NhArrayCase.params("matmul", rng, cfg, m=len(rows), n=n, k=k, a_signed=True, a_zp=0,
                           b_signed=b_signed, out_fmt=out_fmt, out_signed=out_signed,
                           out_zp=out_zp, bias=True, clip=None)
    case = NhArrayCase("matmul", rng, p)
    lo, hi = (-128, 127) if b_signed else (0, 255)
    e = np.where(rng.integers(0, 2, size=n) == 1, 1, -1)
    b_zp = rng.integers(lo + 1, hi, size=n).astype(np.int64)
    a = rng.integers(-128, 128, size=(len(rows), k)).astype(np.int64)
    a[:, 0] = rows
    b = np.repeat(b_zp[None, :], k, axis=0)
    b[0, :] = b_zp + e
    case.a = a.astype(np.int8)
    case.b = b.astype(np.int8 if b_signed else np.uint8)
    case.b_zp = b_zp
    case.bias_v = np.array([c[0] for c in cols], dtype=np.int64)
    case.mult = np.array([c[1] for c in cols], dtype=np.int64)
    case.shift = np.array([c[2] for c in cols], dtype=np.int64)
    case.e = e
    return case


def sweep_columns(rng, shifts):
    """(bias, mult, shift) per column: ties of both signs where the shift
    allows one, extreme multipliers with extreme biases, and random
    multipliers of both signs with a bias that lands near the output range.
    The bias is the tie's v itself, so the row d(m) = 0 sits on the tie."""
    cols = []
    for i, shift in enumerate(shifts):
        shift = int(shift)
        kind = i % 5
        tie = None
        if kind in (0, 1, 2):
            tie = tie_params(rng, shift, 1 if kind != 1 else -1)
        if tie is not None:
            mult, v = tie
            cols.append((v, mult, shift))
        elif kind != 4:
            # Kind 3, or a shift at which no tie exists.
            cols.append((int(rng.choice(EXTREME_BIASES)), int(rng.choice(EXTREME_MULTS)), shift))
        else:
            mult = int(rng.integers(INT32_MIN, INT32_MAX + 1))
            target = float(rng.uniform(-200, 200)) * 2.0**(31 + shift)
            bias = int(np.clip(round(target / mult) if mult else 0, INT32_MIN, INT32_MAX))
            cols.append((bias, mult, shift))
    return cols


class Tally:
    """Classes of the INT8 results reached, from onnxruntime's accumulators
    and the specification's formula (Python integers)."""

    def __init__(self):
        self.tie_pos = 0
        self.tie_neg = 0
        self.sat_hi = 0
        self.sat_lo = 0
        self.shifts = set()
        self.neg_mults = 0

    def add(self, case):
        p = case.p
        v = case.onnx_int32().astype(np.int64)
        lo, hi = (-128, 127) if p["out_signed"] else (0, 255)
        for n in range(p["n"]):
            shift, mult = int(case.shift[n]), int(case.mult[n])
            s = 31 + shift
            self.shifts.add(shift)
            self.neg_mults += int(mult < 0)
            for m in range(v.shape[0]):
                prod = int(v[m, n]) * mult
                q = (prod + (1 << (s - 1))) >> s
                r = q + p["out_zp"]
                inside = lo <= r <= hi
                if prod % (1 << s) == 1 << (s - 1) and inside:
                    if prod > 0:
                        self.tie_pos += 1
                    else:
                        self.tie_neg += 1
                self.sat_hi += int(r > hi)
                self.sat_lo += int(r < lo)

    def describe(self):
        return (f"ties inside the output range: {self.tie_pos} positive, {self.tie_neg} "
                f"negative; saturated {self.sat_hi} high, {self.sat_lo} low; "
                f"{len(self.shifts)} shift values; {self.neg_mults} negative multipliers")


def bias_wraps(case):
    """Results whose acc + bias left the int32 range (wrapped), from the
    structured accumulators d(m) e(n)."""
    acc = np.array(ROW_VALUES, dtype=np.int64)[:, None] * case.e[None, :]
    total = acc + case.bias_v[None, :]
    return int(((total < INT32_MIN) | (total > INT32_MAX)).sum())


@pyuvm.test()
class TestRequantEdges(NhBaseTest):
    """Shift sweeps 0..255, extreme multipliers and biases, ties, saturation,
    zero points at the range ends, INT8 and INT32 outputs."""

    SEED = SEED_REQUANT_EDGES
    CYCLE_LIMIT = 600_000
    INIT_LIMIT = 40_000

    async def body(self):
        rng = self.rng
        cases = []
        tally = Tally()
        for i, (out_signed, out_zp) in enumerate(OUT_CONFIGS):
            if i in FULL_SWEEPS:
                shifts = rng.permutation(SWEEP_COLS)
            else:
                # Mostly the shifts at which ties and unsaturated results
                # exist, some above.
                shifts = np.where(rng.integers(0, 4, size=SWEEP_COLS) == 0,
                                  rng.integers(33, 256, size=SWEEP_COLS),
                                  rng.integers(0, 33, size=SWEEP_COLS))
            cols = sweep_columns(rng, shifts)
            case = structured_case(rng, self.cfg, "int8", out_signed, out_zp, cols)
            cases.append(case)
        # INT32 outputs: biases at the int32 ends, so that acc + bias wraps in
        # both directions; multipliers and shifts that an INT8 output would
        # use are present in the records and must not affect the result.
        cols = [(int(rng.choice(EXTREME_BIASES)), int(rng.choice(EXTREME_MULTS)),
                 int(rng.integers(0, 256))) for _ in range(40)]
        case = structured_case(rng, self.cfg, "int32", True, 0, cols)
        cases.append(case)
        # Random operands over the full 8-bit ranges with extreme biases and
        # multipliers of both signs (INT8 and INT32 outputs).
        for out_fmt in ("int8", "int32", "int8"):
            p = NhArrayCase.params("matmul", rng, self.cfg, m=20, n=20, k=40, out_fmt=out_fmt,
                                   bias=True, clip=None)
            case = NhArrayCase("matmul", rng, p)
            n = p["n"]
            sign = np.where(rng.integers(0, 2, size=n) == 1, 1, -1)
            case.mult = (case.mult * sign).astype(np.int64)
            case.mult[:4] = [INT32_MIN, INT32_MAX, -(1 << 30), INT32_MIN + 1]
            case.bias_v[4:8] = [INT32_MIN, INT32_MAX, INT32_MIN + 1, INT32_MAX - 1]
            cases.append(case)
        macro = self.cfg.name == "macrocell"
        if macro:
            # The first two shift sweeps and the INT32 command only.
            cases = [cases[0], cases[1], cases[len(OUT_CONFIGS)]]
        wraps = {"int8": 0, "int32": 0}
        for case in cases:
            if case.p["out_fmt"] == "int8":
                tally.add(case)
            if hasattr(case, "e"):
                wraps[case.p["out_fmt"]] += bias_wraps(case)
        wrapped = (f"{wraps['int8']} INT8 and {wraps['int32']} INT32 results whose acc + bias "
                   "wraps")
        self.logger.info(f"stimulus: {tally.describe()}; {wrapped}")
        print(f"REQUANT EDGES: {self.cfg.name}: {len(cases)} commands; {tally.describe()}; "
              f"{wrapped}")
        self.sb.expect(tally.shifts == set(range(256)),
                       f"stimulus covers {len(tally.shifts)} of the 256 shift values")
        min_ties = 10 if macro else 100
        self.sb.expect(tally.tie_pos >= min_ties and tally.tie_neg >= min_ties,
                       f"stimulus ties: {tally.describe()}")
        self.sb.expect(tally.sat_hi > 0 and tally.sat_lo > 0,
                       f"stimulus saturation: {tally.describe()}")
        self.sb.expect(wraps["int8"] > 0 and wraps["int32"] > 0, f"stimulus: {wrapped}")
        checked = await self.run_array_cases(cases)
        self.logger.info(f"{len(cases)} matmuls, {checked} INT32 results checked against "
                         "onnxruntime")
