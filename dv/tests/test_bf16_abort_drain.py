"""Software abort while a BF16 MATMUL drains.

A job loads BF16 operands, runs a BF16 MATMUL of 32 x 32 x 32 (64 tiles of
the smallcell, FP32 output: each tile drains through the floating-point
output path) and writes the result back; a monitor counts drain vectors
accepted by the vector unit, and once a quarter of them have been taken,
with the command not complete, software sets CTRL.abort. Checks: the abort
came during the drain (drain vectors taken before it, the MATMUL not
completed); no write of the aborted job lands after it (its output DMA and
record slot); the engines return to idle; ring 0 halts; the fault record
and IRQ_STATUS match the model (SW_ABORT, the job's id); no completion
record; the memory image matches the model where it is determined. After
RING_CTRL.restart a new BF16 MATMUL and a BF16 convolution complete and
match the model bit for bit and float64 NumPy within the bound, so no
partial sum of the aborted command survives into them.
"""

import pyuvm

from env.nh_fp_abort_drain import NhFpAbortDrainTest
from env.nh_fp_array_case import NhFpArrayCase

SEED_BF16_ABORT = 0xBFAB


@pyuvm.test()
class TestBf16AbortDrain(NhFpAbortDrainTest):
    """CTRL.abort during the drain of a BF16 MATMUL, then clean BF16 jobs."""

    SEED = SEED_BF16_ABORT
    JOB = 0x21
    ABORT_SPAN = "the drain"
    ABORT_WHAT = "abort during a BF16 drain"

    def aborted_case(self):
        p = NhFpArrayCase.fp_params("matmul", self.rng, self.cfg, m=32, n=32, k=32,
                                    out_fmt="fp32")
        return NhFpArrayCase("matmul", self.rng, p), p

    def clean_cases(self):
        cases = []
        for kind in ("matmul", "conv"):
            q = NhFpArrayCase.fp_params(kind, self.rng, self.cfg, out_fmt="fp32", a_kmajor=False,
                                        b_kmajor=False)
            cases.append(NhFpArrayCase(kind, self.rng, q))
        return cases
