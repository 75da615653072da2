"""Software abort while an FP8 MATMUL runs, then clean FP8 commands.

The operand sequencer emits each FP8 k-step as the two byte steps of the
widened BF16 element (operand sequencer page, "FP8"), so an abort can come
between the two beats of a k-step. A job loads E4M3 operands, runs an FP8
MATMUL of 32 x 32 x 32 (64 tiles of the smallcell, FP32 output) and writes
the result back; a monitor counts the drain vectors accepted by the vector
unit, and once a quarter of them have been taken, with the command not
complete (later tiles are still being emitted then), software sets
CTRL.abort. Checks, as for the BF16 abort test: the abort came during the
command (drain vectors taken, the MATMUL not completed, not every vector
drained); no write of the aborted job lands after it (its output DMA and
record slot); the engines return to idle; ring 0 halts; the fault record
and ring registers match the model (SW_ABORT, the job's id); no completion
record; the memory image matches the model where it is determined. After
RING_CTRL.restart an E5M2 MATMUL, an E4M3 CONV and an E5M2 DWCONV complete
and match the model bit for bit and float64 NumPy and onnxruntime within
the bound, so no beat state or partial sum of the aborted command survives
into them.
"""

import pyuvm

from env.nh_fp8_array_case import NhFp8ArrayCase
from env.nh_fp_abort_drain import NhFpAbortDrainTest

SEED_FP8_ABORT = 0xF8AB


@pyuvm.test()
class TestFp8AbortDrain(NhFpAbortDrainTest):
    """CTRL.abort during an FP8 MATMUL, then clean FP8 jobs."""

    SEED = SEED_FP8_ABORT
    JOB = 0x31
    ABORT_SPAN = "the command"
    ABORT_WHAT = "abort during an FP8 MATMUL"

    def aborted_case(self):
        p = NhFp8ArrayCase.fp8_params("matmul", self.rng, self.cfg, "e4m3", m=32, n=32, k=32,
                                      out_fmt="fp32", clip=None)
        return NhFp8ArrayCase("matmul", self.rng, p), p

    def clean_cases(self):
        cases = []
        for kind, fmt in (("matmul", "e5m2"), ("conv", "e4m3"), ("dwconv", "e5m2")):
            q = NhFp8ArrayCase.fp8_params(kind, self.rng, self.cfg, fmt, out_fmt="fp32",
                                          clip=None, specials=1)
            cases.append(NhFp8ArrayCase(kind, self.rng, q))
        return cases
