"""CONV and DWCONV with FP8 E4M3 and E5M2 outputs (OUT_F8) from INT8, BF16
and FP8 inputs, against the model, the conversion rules and float64 NumPy.

Descriptors, jobs and numerics, "FP8 outputs": the drain post-processing of
CONV and DWCONV stores ``fp8(v)`` of the floating-point output path's ``v``
for every IN_FMT, one byte per element at ``C + m*C_stride + n`` as INT8
output. Cases: for each input format (INT8, BF16, FP8 E4M3, FP8 E5M2) a
CONV (random kernel, stride, dilation, batch, halo inserted by the DMA or a
padded image, either weight layout) and a DWCONV (grouped mode, N = C),
the FP8 output format alternating, per-column scales and biases that send
columns into saturation, the subnormals, near the largest value and near
1; special codes (NaN, infinities, the largest value, subnormals, -0) in
the input of the FP8 cases and a NaN weight at tap (0, 0) of their output
channel 0. Each runs with its FP32 twin (the same command
with OUT_FMT FP32) as one job under memory latency and stalls
(``NhFp8OutTest``). Checks: every record OK, the memory image against the
model bit for bit, each FP8 result against the table conversion of the
stored FP32 twin, each result within the float64 and onnxruntime bounds,
and saturated, subnormal and NaN results reached. The macrocell runs two
of the cases (``MACRO_CASES``).
"""

import pyuvm

from env import nh_fp8_out
from env.nh_fp8_array_case import NhFp8ArrayCase
from env.nh_fp8_out_test import NhFp8OutTest
from env.nh_fp_array_case import NhFpArrayCase
from env.nh_mem_config import NhMemConfig

CONFIGS = ("smallcell", "macrocell")
SEED_FP8_OUT_CONV = 0xF80C
INPUTS = ("int8", "bf16", "e4m3", "e5m2")
NAN_CODE = 0x7F  # NaN in both FP8 formats
# The macrocell runs a CONV and a DWCONV (E4M3 and E5M2 outputs).
MACRO_CASES = (("int8", "conv"), ("e4m3", "dwconv"))


@pyuvm.test()
class TestFp8OutConv(NhFp8OutTest):
    """FP8-output CONV and DWCONV from every input format."""

    SEED = SEED_FP8_OUT_CONV
    CYCLE_LIMIT = 1_500_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        macro = self.cfg.name == "macrocell"
        cases = []
        for i, in_name in enumerate(INPUTS):
            for j, kind in enumerate(("conv", "dwconv")):
                if macro and (in_name, kind) not in MACRO_CASES:
                    continue
                fmt = nh_fp8_out.FP8_OUTS[(i + j) % 2]
                fields = dict(out_fmt=fmt, clip=None)
                if kind == "conv":
                    fields["b_kmajor"] = bool(i % 2)
                if in_name in ("int8", "bf16"):
                    p = NhFpArrayCase.fp_params(kind, self.rng, self.cfg, in_fmt=in_name,
                                                limits={"c": 12}, **fields)
                    cases.append(NhFpArrayCase(kind, self.rng, p))
                else:
                    fields["specials"] = 4 if macro else int(self.rng.integers(1, 4))
                    p = NhFp8ArrayCase.fp8_params(kind, self.rng, self.cfg, in_name,
                                                  limits={"c": 12}, **fields)
                    case = NhFp8ArrayCase(kind, self.rng, p)
                    # A NaN weight at tap (0, 0) of channel 0, which every
                    # output of output channel 0 uses.
                    case.wt.reshape(-1)[0] = NAN_CODE
                    cases.append(case)
        classes = await self.run_twin_cases(cases)
        self.logger.info(f"{len(cases)} FP8-output convolutions: {classes}")
        for key in ("saturated", "subnormal", "nan"):
            self.sb.expect(classes.get(key, 0) > 0,
                           f"no result in class {key}: the stimulus missed it")
