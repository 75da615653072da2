"""MATMUL with a nibble-plane A (mode word A_PLANE) against the model and
NumPy, grouped and not.

An INT8 A is split into its planes, ``a = 16*a_hi + a_lo`` with ``a_hi``
signed and ``a_lo`` unsigned 4-bit, packed two elements per byte (element k
in byte k >> 1, even k in bits 3:0). For each shape the test runs the high
plane (its elements weighed by 16, as the mode word defines), the low plane
and the INT8 A with the same B and parameter records (INT32 outputs, bias
included in each), checks each against NumPy, and checks on the outputs of
the device that ``hi + lo - bias`` equals the INT8 result (each run adds the
bias once). Shapes: odd K (a half-filled last
byte), K below and above eight, N above the array's columns, grouped with
the attention's group of a head, and an INT8-output run of each plane.
"""

import numpy as np
import pyuvm

from env.nh_matmul_mode_test import NhMatmulModeTest, pack_nibbles, round8, wrap32

CONFIGS = ("smallcell",)
SEED_MM_NIBBLE = 0x41BB


@pyuvm.test()
class TestMatmulNibble(NhMatmulModeTest):
    """High and low nibble planes of A, grouped and not."""

    SEED = SEED_MM_NIBBLE
    CYCLE_LIMIT = 400_000

    async def planes_case(self, job, name, m, n, k, grouped=False, group_k=0):
        rng = self.rng
        a8 = rng.integers(-128, 128, (m, k)).astype(np.int64)
        hi, lo = a8 >> 4, a8 & 15
        self.sb.expect(bool(np.array_equal(16 * hi + lo, a8)), f"{name}: plane split")
        _, _, _, b, b_img, b_st = self.operands(m, n, k, grouped, 0, False, True)
        width = round8((k + 1) // 2)
        results = {}
        # The same parameter records for the three runs: the same seed state.
        state = self.rng.bit_generator.state
        # The high plane's operand is 16 times its nibble.
        for plane, vals, nibs, tag in ((1, 16 * hi, hi, "high"), (2, lo, lo, "low")):
            self.rng.bit_generator.state = state
            ops = (vals, pack_nibbles(nibs, width), width, b, b_img, b_st)
            results[tag] = await self.run_case(job, f"{name}, {tag} plane", m, n, k,
                                               grouped=grouped, group_k=group_k,
                                               a_plane=plane, operands=ops)
            job += 1
        self.rng.bit_generator.state = state
        a_st = round8(k)
        a_img = np.zeros((m, a_st), dtype=np.uint8)
        a_img[:, :k] = a8 & 0xFF
        results["int8"] = await self.run_case(job, f"{name}, INT8 A", m, n, k, grouped=grouped,
                                              group_k=group_k, a_signed=True,
                                              operands=(a8, a_img, a_st, b, b_img, b_st))
        # Recombination on the device's outputs: each run added the same bias.
        self.rng.bit_generator.state = state
        bias = self.rng.integers(-3000, 3000, n)
        s = {t: wrap32(np.where(r >= 1 << 31, r - (1 << 32), r)) for t, r in results.items()}
        comb = wrap32((s["high"] - bias) + (s["low"] - bias) + bias)
        bad = int((comb != s["int8"]).sum())
        self.sb.expect(bad == 0, f"{name}: {bad} elements where hi + lo differs from the "
                       "INT8 result")
        return job + 1

    async def body(self):
        cols = self.cfg.array_cols
        await self.log_desc()
        job = 0x70
        job = await self.planes_case(job, "odd K", 9, 3, 13)
        job = await self.planes_case(job, "K of five", 5, cols + 1, 5)
        job = await self.planes_case(job, "long K", 6, 2, 90)
        job = await self.planes_case(job, "grouped", 11, cols, cols * 16, grouped=True,
                                     group_k=16)
        job = await self.planes_case(job, "grouped, odd GROUP_K", 7, 3, 3 * 9, grouped=True,
                                     group_k=9)
        for plane in (1, 2):
            await self.run_case(job, f"plane {plane}, INT8 output", 8, cols + 2, 30,
                                a_plane=plane, out_fmt="int8")
            job += 1
