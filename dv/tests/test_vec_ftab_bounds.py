"""Function-table error bounds through the RTL over the whole input range.

The function-table image of the generator is loaded, then EXP, RECIP,
RSQRT, SILU and GELU each run over 1,024 FP32 inputs: every exponent field
(0 to 255, so subnormal inputs, infinities and NaN are included) of both
signs with two random fractions each, which fall in every segment of the
table over the runs. Each result must match the model bit for bit (the
memory image), and, where float64 gives a normal result, lie within the
relative bounds of Descriptors, jobs and numerics, "Vector numerics"
(exp 2.2e-5, recip 6.1e-5, rsqrt 2.3e-5, silu 9e-5 for x >= -80, gelu 1.1e-4
against the tanh form for x >= -9, written as x * sigmoid(z) so that
float64 does not cancel); below those limits silu and gelu must be within
1e-32 and 1e-27 of zero.
"""

import numpy as np
import pyuvm

from env.nh_vec_test import NhVecTest
from model import nh_fp
from model import nh_vec as V

SEED_VEC_FTAB_BOUNDS = 0xB0DD
COUNT = 1024
GELU_K = 2.0 * np.sqrt(2.0 / np.pi)
BOUNDS = {"exp": (2.2e-5, None, None), "recip": (6.1e-5, None, None),
          "rsqrt": (2.3e-5, None, None), "silu": (9e-5, -80.0, 1e-32),
          "gelu": (1.1e-4, -9.0, 1e-27)}


def reference(op, x):
    with np.errstate(all="ignore"):
        if op == "exp":
            return np.exp(x)
        if op == "recip":
            return 1.0 / x
        if op == "rsqrt":
            return 1.0 / np.sqrt(x)
        if op == "silu":
            return x / (1.0 + np.exp(-x))
        return x / (1.0 + np.exp(-GELU_K * (x + 0.044715 * x**3)))


@pyuvm.test()
class TestVecFtabBounds(NhVecTest):
    """exp, recip, rsqrt, silu and gelu over every exponent, within bounds."""

    SEED = SEED_VEC_FTAB_BOUNDS
    CYCLE_LIMIT = 600_000

    async def body(self):
        table, a, c = 0x0, 0x800, 0x1800
        job = 1
        await self.run_job(job, self.table_load(job, table), "memory after the table load")
        for op in sorted(BOUNDS):
            job += 1
            exp_field = np.repeat(np.arange(256, dtype=np.uint32), 4)
            sign = np.tile(np.array([0, 0, 1, 1], dtype=np.uint32), 256)
            frac = self.rng.integers(0, 1 << 23, size=COUNT).astype(np.uint32)
            x = (sign << 31) | (exp_field << 23) | frac
            body = [self.load(job, x.astype("<u4").tobytes(), a)]
            body.append(V.vec(job, op, 1, COUNT, a, 4 * COUNT, c, 4 * COUNT, fence=True))
            store, mem = self.store(job, c, 4 * COUNT, fence=True)
            body.append(store)
            await self.run_job(job, body, f"memory after {op}")
            got = nh_fp.to_f64(np.frombuffer(self.mem.read_bytes(mem, 4 * COUNT), "<u4"))
            xf = nh_fp.to_f64(x)
            ref = reference(op, xf)
            bound, lim, tiny = BOUNDS[op]
            with np.errstate(all="ignore"):
                normal = np.isfinite(ref) & (np.abs(ref) >= 2.0**-126) & (np.abs(ref) < 2.0**127)
                if lim is not None:
                    normal &= xf >= lim
                rel = np.abs(got[normal] - ref[normal]) / np.abs(ref[normal])
            worst = float(rel.max()) if rel.size else 0.0
            self.logger.info(f"{op}: {int(normal.sum())} normal results, worst relative error "
                             f"{worst:.3e} (bound {bound:.1e})")
            print(f"FTAB BOUND: {op} worst relative error {worst:.3e} over {int(normal.sum())} "
                  f"inputs (bound {bound:.1e})")
            self.sb.expect(rel.size > 400, f"{op}: only {rel.size} inputs with a normal result")
            self.sb.expect(worst <= bound, f"{op}: relative error {worst:.3e} above {bound:.1e}")
            if lim is not None:
                below = np.isfinite(xf) & (xf < lim)
                big = float(np.abs(got[below]).max()) if below.any() else 0.0
                self.sb.expect(big <= tiny, f"{op}: |result| {big:.3e} below x = {lim}")
