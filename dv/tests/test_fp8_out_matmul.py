"""MATMUL with FP8 E4M3 and E5M2 outputs (OUT_F8) from INT8, BF16 and FP8
inputs, against the model, the conversion rules and float64 NumPy.

Descriptors, jobs and numerics, "FP8 outputs": with OUT_F8 (header w1 bit
7) OUT_FMT 0 is FP8 E4M3 and 1 FP8 E5M2; the stored byte is ``fp8(v)`` of
the FP32 ``v`` of the floating-point output path (the ``v`` that OUT_FMT
FP32 stores), rounded once to nearest even, with subnormal results, signed
zeros below half the smallest subnormal, saturation to the largest finite
value of the sign and 0x7F for every NaN; OUT_ZP, OUT_SIGNED and the clip
are ignored; one byte per element as INT8 output.

Part 1: for each input format (INT8, BF16, FP8 E4M3, FP8 E5M2) and each
FP8 output format, one random MATMUL (random M, N and K with edge tiles,
the four A and B layouts in turn, per-column FP32 scale and bias or INT32
bias chosen so that columns saturate, reach the subnormals, stay near the
largest value or near 1, mostly power-of-two scales so that some results
are rounding ties; special FP8 codes, a NaN among them, in half of the
FP8-input cases; the clip fields set in some cases, FP_PATH in some,
random OUT_ZP and OUT_SIGNED), each run with its FP32 twin (the same
command with OUT_FMT FP32), under memory latency, stalls and reordering. Part 2: per input
format (and INT4 weights) and output format the directed boundary job
(``NhFp8OutTest.directed_job``: ties to even among normals and subnormals,
the value above a tie whose BF16 rounding is the tie, half the smallest
subnormal, the subnormal/normal border, the largest value and the tie
above it, huge values, infinities, NaN, signed zeros, through rows with
signed zeros, NaN, infinity or the largest value). Checks: every record
OK, the memory image against the model bit for bit, each FP8 result
against the table conversion of the stored FP32 twin, each result within
the float64 and onnxruntime bounds, every directed result against the
rules on exact fractions, and the boundary classes reached: saturated,
subnormal results, results rounding to zero and NaN by the random cases,
and those, ties and -0 by the directed jobs. The macrocell runs three of
the random cases and three of the directed jobs (``MACRO_RANDOM``,
``MACRO_DIRECTED``).
"""

import pyuvm

from env import nh_fp8_out
from env.nh_fp8_array_case import NhFp8ArrayCase
from env.nh_fp8_out_test import NhFp8OutTest
from env.nh_fp_array_case import NhFpArrayCase
from env.nh_mem_config import NhMemConfig

CONFIGS = ("smallcell", "macrocell")
SEED_FP8_OUT_MATMUL = 0xF80A
NAN_CODE = 0x7F  # NaN in both FP8 formats
LAYOUTS = ((False, False), (True, False), (False, True), (True, True))
INPUTS = ("int8", "bf16", "e4m3", "e5m2")
# The macrocell runs a subset (its simulation is slower; the conversion is
# the same per lane): three random cases and three directed jobs.
MACRO_RANDOM = (("int8", "e4m3"), ("bf16", "e5m2"), ("e4m3", "e5m2"))
MACRO_DIRECTED = (("int8", "e4m3"), ("e5m2", "e5m2"), ("int4", "e4m3"))


@pyuvm.test()
class TestFp8OutMatmul(NhFp8OutTest):
    """FP8-output MATMULs from every input format; directed boundaries."""

    SEED = SEED_FP8_OUT_MATMUL
    CYCLE_LIMIT = 1_500_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.stressed()

    def make_case(self, i, in_name, fmt):
        a_kmajor, b_kmajor = LAYOUTS[i % 4]
        fields = dict(a_kmajor=a_kmajor, b_kmajor=b_kmajor, out_fmt=fmt, clip=None)
        if in_name in ("int8", "bf16"):
            p = NhFpArrayCase.fp_params("matmul", self.rng, self.cfg, in_fmt=in_name, **fields)
            case = NhFpArrayCase("matmul", self.rng, p)
        else:
            fields["specials"] = int(self.rng.integers(2, 6)) if i % 2 else 0
            p = NhFp8ArrayCase.fp8_params("matmul", self.rng, self.cfg, in_name, **fields)
            case = NhFp8ArrayCase("matmul", self.rng, p)
            if fields["specials"]:
                # At least one NaN code among the special codes of A.
                flat = case.a.reshape(-1)
                flat[int(self.rng.integers(0, flat.size))] = NAN_CODE
        if i % 3 == 1:
            case.p["ignored_clip"] = (int(self.rng.integers(-100, -50)),
                                      int(self.rng.integers(50, 100)))
        case.p["fp_path"] = i % 4 == 2
        return case

    async def body(self):
        macro = self.cfg.name == "macrocell"
        cases = []
        combos = [(in_name, fmt) for in_name in INPUTS for fmt in nh_fp8_out.FP8_OUTS]
        for i, (in_name, fmt) in enumerate(combos):
            if not macro or (in_name, fmt) in MACRO_RANDOM:
                cases.append(self.make_case(i, in_name, fmt))
        random_classes = await self.run_twin_cases(cases)
        self.logger.info(f"{len(cases)} random FP8-output matmuls: {random_classes}")
        for key in ("saturated", "subnormal", "to_zero", "nan"):
            self.sb.expect(random_classes.get(key, 0) > 0,
                           f"no random result in class {key}: the stimulus missed it")
        job = 0x40
        directed = {}
        for in_name in INPUTS + ("int4", ):
            for fmt in nh_fp8_out.FP8_OUTS:
                if macro and (in_name, fmt) not in MACRO_DIRECTED:
                    continue
                nh_fp8_out.add_classes(directed, await self.directed_job(job, in_name, fmt))
                job += 1
        self.logger.info(f"directed jobs: {directed}")
        for key in ("saturated", "subnormal", "to_zero", "tie", "nan", "neg_zero"):
            self.sb.expect(directed.get(key, 0) > 0, f"no directed result in class {key}")
