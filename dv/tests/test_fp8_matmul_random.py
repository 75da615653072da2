"""Random FP8 matmuls (E4M3 and E5M2) from ring to memory against the model,
float64 NumPy and onnxruntime, and FP8 special values against the rules.

Descriptors, jobs and numerics, ARRAY: IN_FMT FP8 E4M3 (3) and FP8 E5M2
(4) hold one byte per element with the INT8 address formulas; each element
is widened exactly to BF16 (every NaN to 0x7FC0, E5M2 infinities to BF16
infinities) and the MATMUL is then the BF16 MATMUL on the widened operands
(FP32 bias and scale, even/odd FP32 partial sums, every output format of
the floating-point path).

Part 1: for each format, the four layouts (A [M][K] or [K][M], B [N][K] or
[K][N]) with random M, N and K (edge tiles on every side of the array),
random finite codes (a narrow or the whole exponent range) and an OUT_FMT
cycling through FP32, BF16, INT32 and INT8 (zero point, saturation, clip);
in half of the cases special codes (NaN of both signs, E5M2 infinities,
the largest finite value, subnormals, -0) replace a few elements of A and
B; then two long-K cases (K = 512, rows of 512 bytes, and K = 777 with both
sides K-major). The memory agent adds random latency, stalls, reordering and
interleaving. Each job's record must be OK, the memory image must match
the model bit for bit, and each result must lie within the bound of the
even/odd order around float64 NumPy (operands decoded by ml_dtypes) and
around onnxruntime's FP32 MatMul (operands decoded by onnxruntime's Cast of
the ONNX FP8 types); a result of a non-finite reference must be the NaN or
infinity (or its integer conversion) of the reference.

Part 2: per format one job of two K = 2 MATMULs whose rows pair special
and boundary codes (signed zeros, NaN, infinities, the largest finite
value, subnormals, x - x) against four B columns, FP32 output without bias
and BF16 output with the biases -0, +inf, NaN and 1 and a -1 scale column;
every stored value is compared with an evaluation of the rules on exact
fractions written in the model's self-tests (the format definitions, the
products, E and O from +0, fl(E + O), bias, scale), and the memory image
with the model.
"""

import sys
from pathlib import Path

import numpy as np
import pyuvm

from env.nh_fp8_array_case import FP8_CODES, NhFp8ArrayCase
from env.nh_fp_test import NhFpTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D
from model import nh_fp as fp

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from model.test_fp8_model import (SPECIAL_COLS, SPECIAL_ROWS,  # noqa: E402
                                  _widened_fraction_ref)

CONFIGS = ("smallcell", "macrocell")
SEED_FP8_MATMUL = 0xF8A1
LAYOUTS = ((False, False), (True, False), (False, True), (True, True))
OUTS = ("fp32", "bf16", "int32", "int8")
SPECIAL_BIASES = [0x80000000, 0x7F800000, 0x7FC00000, 0x3F800000]
SPECIAL_SCALES = [1.0, 1.0, -1.0, 0.125]


@pyuvm.test()
class TestFp8MatmulRandom(NhFpTest):
    """Random FP8 matmuls in every layout and output format; special codes."""

    SEED = SEED_FP8_MATMUL
    CYCLE_LIMIT = 900_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.stressed()

    async def body(self):
        cases = []
        i = 0
        for fmt in ("e4m3", "e5m2"):
            for a_kmajor, b_kmajor in LAYOUTS:
                fields = dict(a_kmajor=a_kmajor, b_kmajor=b_kmajor, out_fmt=OUTS[i % 4],
                              specials=int(self.rng.integers(2, 6)) if i % 2 else 0)
                if OUTS[i % 4] != "int8":
                    fields["clip"] = None
                p = NhFp8ArrayCase.fp8_params("matmul", self.rng, self.cfg, fmt, **fields)
                cases.append(NhFp8ArrayCase("matmul", self.rng, p))
                i += 1
        # Long K: rows of 512 bytes (the row-stride multiple of 512 of the
        # sides' pacing rule) and a K-major pair with a short last group.
        # M and N stay within 8 so that the K-major pair (K lines of 8 bytes
        # per side) fits the smallcell's scratchpad.
        for fmt, k, a_kmajor, b_kmajor in (("e4m3", 512, False, False),
                                           ("e5m2", 777, True, True)):
            p = NhFp8ArrayCase.fp8_params("matmul", self.rng, self.cfg, fmt, k=k,
                                          a_kmajor=a_kmajor, b_kmajor=b_kmajor,
                                          out_fmt="fp32", clip=None, specials=0,
                                          limits={"m": 8, "n": 8})
            cases.append(NhFp8ArrayCase("matmul", self.rng, p))
        jobs = await self.run_fp_cases(cases)
        self.sb.expect(jobs == len(cases), f"{jobs} of {len(cases)} jobs ran")
        special = sum(c.non_finite_results() for c in cases)
        self.logger.info(f"{len(cases)} FP8 matmuls, {special} results of a non-finite "
                         "reference")
        self.sb.expect(special > 0, "no case reached a NaN or infinity (the special codes "
                       "were not exercised)")
        for n, fmt in enumerate(("e4m3", "e5m2")):
            await self.special_job(0x40 + n, fmt)

    async def special_job(self, job, fmt):
        """Part 2 (module text) for one format."""
        in_fmt = FP8_CODES[fmt]
        rows, cols = SPECIAL_ROWS[in_fmt], SPECIAL_COLS[in_fmt]
        m, n, k = len(rows), len(cols), 2
        a_img = np.zeros((m, 8), np.uint8)
        a_img[:, :k] = np.array(rows, np.uint8)
        b_img = np.zeros((n, 8), np.uint8)
        b_img[:, :k] = np.array(cols, np.uint8)
        scale_w = [int(np.array([s], np.float32).view(np.int32)[0]) for s in SPECIAL_SCALES]
        to_i32 = lambda u: u - (1 << 32) if u >= (1 << 31) else u
        rec0 = D.param_records(0, scale_w, 0, 0)
        rec1 = D.param_records([to_i32(b) for b in SPECIAL_BIASES], scale_w, 0, 0)
        a_sp, b_sp, p0_sp, p1_sp, c0_sp, c1_sp = 0, 256, 512, 640, 1024, 2048
        loads = []
        for data, spad in ((a_img.tobytes(), a_sp), (b_img.tobytes(), b_sp), (rec0, p0_sp),
                           (rec1, p1_sp)):
            mem = self.builder.put(data)
            loads.append(D.dma(job, 0, "rd", mem, spad, len(data)))
        mm = dict(m=m, n=n, k=k, a_stride=8, b_stride=8, a_signed=False, b_signed=False,
                  in_fmt=in_fmt, fence=True)
        ops = [D.matmul(job, a_sp, b_sp, c0_sp, p0_sp, c_stride=16, out_fmt="fp32", bias=False,
                        **mm),
               D.matmul(job, a_sp, b_sp, c1_sp, p1_sp, c_stride=8, out_fmt="bf16", bias=True,
                        **mm)]
        c0_mem = self.builder.alloc(16 * m)
        c1_mem = self.builder.alloc(8 * m)
        outs = [D.dma(job, 1, "wr", c0_mem, c0_sp, 16 * m, fence=True),
                D.dma(job, 2, "wr", c1_mem, c1_sp, 8 * m, fence=True)]
        descs, rec = self.builder.job(job, loads + ops + outs)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(rec, job, D.ST_OK)
        self.check_memory(f"memory after the {fmt} special-value job")
        got0 = np.frombuffer(self.mem.read_bytes(c0_mem, 16 * m), "<u4").reshape(m, n)
        got1 = np.frombuffer(self.mem.read_bytes(c1_mem, 8 * m), "<u2").reshape(m, n)
        bad = 0
        for i, (a0, a1) in enumerate(rows):
            for j, (b0, b1) in enumerate(cols):
                v0 = _widened_fraction_ref((a0, a1), (b0, b1), in_fmt, 0, scale_w[j] & 0xFFFFFFFF)
                v1 = _widened_fraction_ref((a0, a1), (b0, b1), in_fmt, SPECIAL_BIASES[j],
                                           scale_w[j] & 0xFFFFFFFF)
                want1 = int(fp.fp32_to_bf16(v1))
                for name, got, want in (("FP32", int(got0[i, j]), v0),
                                        ("BF16 with bias", int(got1[i, j]), want1)):
                    ok = got == want
                    bad += not ok
                    self.sb.expect(ok, f"{fmt} {name} row {i} ({a0:#04x}, {a1:#04x}) column "
                                   f"{j}: {got:#x}, expected {want:#x}")
        self.logger.info(f"{fmt} special values: {2 * m * n} results, {bad} wrong")
