"""Software abort in the middle of an FP8-output tile's drain.

The rounds of test_abort_drain with an FP8 output: each aborted MATMUL has
INT8 inputs and OUT_F8 with OUT_FMT FP8 E4M3, so every tile drains through
the floating-point output path and its lanes' FP8 conversion (Descriptors,
jobs and numerics, "FP8 outputs"), one byte per element as INT8 output,
under drain back-pressure from DMA traffic with the higher scratchpad
priority (the INT32 sums of INT8 inputs keep their checksum compare, so a
false checksum fault would show in the fault record). CTRL.abort comes at
a random point of the command's k-steps and drain; the checks are those of
the INT8 test (``NhAbortDrainTest``): the SW_ABORT record, ring 0 halted,
no completion record, no vector-unit scratchpad write and no AXI write of
the result after the abort, the memory image against the model where it
is determined, an abort inside a tile's drain in at least one round. After
each restart a clean MATMUL with FP8 E4M3 inputs and an FP8 E5M2 output
runs with its FP32 twin (``NhFp8OutTest``): record OK, memory against the
model, the FP8 result against the table conversion of the twin and within
the float64 bound. Six rounds, as the INT8 test.
"""

import pyuvm

from env.nh_abort_drain import NhAbortDrainTest
from env.nh_fp8_array_case import NhFp8ArrayCase
from env.nh_fp8_out_test import NhFp8OutTest
from env.nh_fp_array_case import NhFpArrayCase

CONFIGS = ("smallcell", "macrocell")
SEED_FP8_OUT_ABORT_DRAIN = 0xAD8F


@pyuvm.test()
class TestFp8OutAbortDrain(NhAbortDrainTest, NhFp8OutTest):
    """CTRL.abort during an FP8-output tile's drain, then a clean FP8 job."""

    SEED = SEED_FP8_OUT_ABORT_DRAIN

    def shape(self):
        shape = super().shape()
        shape.update(out_fmt="e4m3", in_fmt="int8", clip=None)
        return shape

    def abort_case(self):
        p = NhFpArrayCase.fp_params("matmul", self.rng, self.cfg, **self.shape())
        return NhFpArrayCase("matmul", self.rng, p)

    async def clean_run(self, job):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        p = NhFp8ArrayCase.fp8_params("matmul", self.rng, self.cfg, "e4m3", m=3 * rows + 1,
                                      n=cols, k=24, out_fmt="e5m2", clip=None, specials=1)
        classes = await self.run_twin_cases([NhFp8ArrayCase("matmul", self.rng, p)],
                                            first_job=job)
        self.logger.info(f"clean job {job:#x} after the abort: {classes}")
        return job + 1
