"""BF16 special values through the array: signed zeros, infinities, NaN and
subnormal inputs, products that flush or overflow.

One job, two MATMULs of M = 13 rows (four row tiles of the smallcell), N =
4, K = 2, A [M][K] holding a pair of special or boundary values per row and
B [N][K] with the columns (1, 1), (+0, 1), (1, 1) and (2^-100, 1); per-column
FP32 scales 1, 1, -1, 1 (the -1 column makes -0 reachable: the partial sums
start at +0, so the accumulator is never -0). The first MATMUL stores FP32
without bias; the second adds the FP32 biases -0, +inf, NaN and a subnormal
(taken as +0) and stores BF16. Every stored value is compared with an
evaluation of Descriptors, jobs and numerics, "Floating-point conventions"
and "BF16 accumulation" written here with exact fractions (products, E and
O from +0, E + O, bias, scale, canonical NaN, flush to zero), and the memory
image with the model.
"""

import sys
from pathlib import Path

import numpy as np
import pyuvm

from env.nh_array_test import NhArrayTest
from model import nh_desc as D
from model import nh_fp as fp

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from model.test_fp import ref_binary  # noqa: E402

SEED_BF16_SPECIAL = 0xBF5E
PINF, NINF, QNAN = 0x7F80, 0xFF80, 0x7FC0
ONE, MONE = 0x3F80, 0xBF80
# Rows of A: (a0, a1) as BF16 bits.
A_ROWS = [
    (0x0000, 0x0000),  # +0 + +0
    (0x8000, 0x8000),  # -0 products into +0 partial sums
    (ONE, MONE),  # x + (-x) = +0
    (PINF, ONE),
    (PINF, NINF),  # inf - inf: NaN
    (NINF, NINF),
    (QNAN, ONE),
    (0xFFC1, 0x0000),  # a NaN with payload and sign: canonical NaN
    (0x0040, ONE),  # subnormal input taken as +0
    (0x8001, 0x8000),  # -subnormal is -0
    (0x7F7F, 0x7F7F),  # E + O overflows at the drain
    (0x3200, 0x0D00),  # 2^-27 and 2^-101: products with 2^-100 flush to zero
    (0x0080, 0x0080),  # smallest normal
]
B_COLS = [(ONE, ONE), (0x0000, ONE), (ONE, ONE), (0x0D80, ONE)]  # 0x0D80 = 2^-100
SCALES = [1.0, 1.0, -1.0, 1.0]
BIASES = [0x80000000, 0x7F800000, 0x7FC00000, 0x00000001]


def widen(b16):
    return int(b16) << 16


def expected(bias_words=None):
    """FP32 v [M][N] from the rules, independently of the model."""
    out = np.zeros((len(A_ROWS), len(B_COLS)), dtype=np.uint32)
    for m, (a0, a1) in enumerate(A_ROWS):
        for n, (b0, b1) in enumerate(B_COLS):
            p0 = ref_binary("mul", widen(a0), widen(b0))
            p1 = ref_binary("mul", widen(a1), widen(b1))
            e = ref_binary("add", 0, p0)
            o = ref_binary("add", 0, p1)
            acc = ref_binary("add", e, o)
            if bias_words is not None:
                acc = ref_binary("add", acc, bias_words[n])
            scale = int(np.array([SCALES[n]], np.float32).view(np.uint32)[0])
            out[m, n] = ref_binary("mul", acc, scale)
    return out


@pyuvm.test()
class TestBf16Special(NhArrayTest):
    """BF16 signed zeros, infinities, NaN and subnormals."""

    SEED = SEED_BF16_SPECIAL
    CYCLE_LIMIT = 200_000

    async def body(self):
        m, n, k = len(A_ROWS), len(B_COLS), 2
        a_img = np.zeros((m, 4), dtype="<u2")
        a_img[:, :2] = np.array(A_ROWS, dtype=np.uint16)
        b_img = np.zeros((n, 4), dtype="<u2")
        b_img[:, :2] = np.array(B_COLS, dtype=np.uint16)
        scale_w = [int(np.array([s], np.float32).view(np.int32)[0]) for s in SCALES]
        to_i32 = lambda u: u - (1 << 32) if u >= (1 << 31) else u
        rec0 = D.param_records(0, scale_w, 0, 0)
        rec1 = D.param_records([to_i32(b) for b in BIASES], scale_w, 0, 0)
        a_spad, b_spad, p0_spad, p1_spad, c0_spad, c1_spad = 0, 256, 512, 640, 1024, 2048
        job = 1
        loads = []
        for data, spad in ((a_img.tobytes(), a_spad), (b_img.tobytes(), b_spad),
                           (rec0, p0_spad), (rec1, p1_spad)):
            mem = self.builder.put(data)
            loads.append(D.dma(job, 0, "rd", mem, spad, len(data)))
        mm = dict(m=m, n=n, k=k, a_stride=8, b_stride=8, a_signed=False, b_signed=False,
                  in_fmt="bf16", fence=True)
        ops = [
            D.matmul(job, a_spad, b_spad, c0_spad, p0_spad, c_stride=16, out_fmt="fp32",
                     bias=False, **mm),
            D.matmul(job, a_spad, b_spad, c1_spad, p1_spad, c_stride=8, out_fmt="bf16",
                     bias=True, **mm),
        ]
        c0_mem = self.builder.alloc(16 * m)
        c1_mem = self.builder.alloc(8 * m)
        outs = [D.dma(job, 1, "wr", c0_mem, c0_spad, 16 * m, fence=True),
                D.dma(job, 2, "wr", c1_mem, c1_spad, 8 * m, fence=True)]
        descs, rec = self.builder.job(job, loads + ops + outs)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(rec, job, D.ST_OK)
        self.check_memory("memory after the special-value job")
        got0 = np.frombuffer(self.mem.read_bytes(c0_mem, 16 * m), "<u4").reshape(m, n)
        got1 = np.frombuffer(self.mem.read_bytes(c1_mem, 8 * m), "<u2").reshape(m, n)
        exp0 = expected()
        exp1 = fp.fp32_to_bf16(expected(BIASES))
        for name, got, exp in (("FP32", got0, exp0), ("BF16 with bias", got1, exp1)):
            for row in range(m):
                for col in range(n):
                    self.sb.expect(int(got[row, col]) == int(exp[row, col]),
                                   f"{name} row {row} {tuple(hex(x) for x in A_ROWS[row])} "
                                   f"column {col}: {int(got[row, col]):#x}, expected "
                                   f"{int(exp[row, col]):#x}")
