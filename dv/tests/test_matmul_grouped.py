"""Grouped MATMUL (mode word GROUPED, GROUP_K) against the model and an
independent NumPy evaluation (one einsum per group).

Output column n sums only the k-steps of its group, [n*GROUP_K,
(n+1)*GROUP_K), with b(k,n) = B[k] taken from one vector of N*GROUP_K
bytes; B_KMAJOR and the B stride are ignored (the cases set them at
random). Cases: random N (below, at and above the array's columns),
GROUP_K and M with random signedness and zero points, INT32 and INT8
outputs; a keep list (M replaced by COUNT); a head mask whose pruned heads'
groups are skipped and whose output columns keep their previous bytes, with
and without a keep list; GROUP_K of one. Every element of the kept rows and
columns is checked against NumPy, the rest against its previous bytes, and
the memory image against the model.
"""

import pyuvm

from env.nh_matmul_mode_test import NhMatmulModeTest

CONFIGS = ("smallcell",)
SEED_MM_GROUPED = 0x6C0B


@pyuvm.test()
class TestMatmulGrouped(NhMatmulModeTest):
    """Grouped MATMUL: random shapes, keep list, head-mask skipped groups."""

    SEED = SEED_MM_GROUPED
    CYCLE_LIMIT = 400_000

    async def body(self):
        rng, cols = self.rng, self.cfg.array_cols
        await self.log_desc()
        job = 0x60
        for i in range(6):
            n = int(rng.integers(1, 2 * cols + 3))
            gk = int(rng.integers(1, max(2, 160 // n)))
            m = int(rng.integers(1, 20))
            a_signed, b_signed = bool(rng.integers(0, 2)), bool(rng.integers(0, 2))
            a_zp = int(rng.integers(-20, 20)) if a_signed else int(rng.integers(0, 40))
            out_fmt = "int32" if i % 3 else "int8"
            await self.run_case(job, f"random {i}", m, n, n * gk, grouped=True, group_k=gk,
                                a_signed=a_signed, b_signed=b_signed, a_zp=a_zp,
                                out_fmt=out_fmt, b_kmajor=bool(rng.integers(0, 2)))
            job += 1
        await self.run_case(job, "keep list", 15, 3, 3 * 24, grouped=True, group_k=24,
                            count=9)
        await self.run_case(job + 1, "head mask", 11, cols + 2, (cols + 2) * 16, grouped=True,
                            group_k=16, mask=0b101001)
        await self.run_case(job + 2, "keep list and head mask, INT8", 13, cols, cols * 20,
                            grouped=True, group_k=20, count=6, mask=0b0110, out_fmt="int8")
        await self.run_case(job + 3, "GROUP_K of one", 7, 2 * cols, 2 * cols, grouped=True,
                            group_k=1)
