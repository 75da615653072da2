"""BF16 accumulation order: even and odd partial sums, combined at the drain.

A BF16 MATMUL of M = 16, N = 4, K = 33 (odd) whose operands spread over
+-12 octaves, so that rounding depends on the order of the additions, and a
directed row whose products are 1 followed by five 2^-24: the even partial
sum stays 1 (each 1 + 2^-24 ties to even), the odd one is 3 * 2^-24, and
fl(E + O) = 1 + 2^-22, while one running sum would give 1. Each stored FP32
value (scale 1, no bias) must equal the specified order (Descriptors, jobs
and numerics, "BF16 accumulation") evaluated here on exact fractions, one
rounding per step; the test also counts the outputs for which one running
sum in k order gives other bits and requires some, so that it can tell the
orders apart. The memory image must match the model.
"""

import numpy as np
import pyuvm

from env.nh_array_test import NhArrayTest
from env.nh_fp_array_case import bf16_values
from model import nh_desc as D
from model.test_fp import ref_binary

SEED_BF16_ORDER = 0xBF0D
M, N, K = 16, 4, 33


def order_sums(a, b):
    """(E/O result, one running sum) per output, as FP32 bits."""
    eo = np.zeros((M, N), dtype=np.uint32)
    seq = np.zeros((M, N), dtype=np.uint32)
    for m in range(M):
        for n in range(N):
            even = odd = run = 0
            for k in range(K):
                p = ref_binary("mul", int(a[m, k]) << 16, int(b[k, n]) << 16)
                if k % 2 == 0:
                    even = ref_binary("add", even, p)
                else:
                    odd = ref_binary("add", odd, p)
                run = ref_binary("add", run, p)
            eo[m, n] = ref_binary("add", even, odd)
            seq[m, n] = run
    return eo, seq


@pyuvm.test()
class TestBf16Order(NhArrayTest):
    """Even/odd partial sums, told apart from one running sum."""

    SEED = SEED_BF16_ORDER
    CYCLE_LIMIT = 200_000

    async def body(self):
        a = bf16_values(self.rng, (M, K), spread=12)
        b = bf16_values(self.rng, (K, N), spread=12)
        # Directed row 0, column 0 of B all ones: products 1, 2^-24 x 5, 0 ...
        a[0, :] = 0
        a[0, :6] = [0x3F80] + [0x3380] * 5
        b[:, 0] = 0x3F80
        a_stride = 2 * 40
        b_stride = 2 * 40
        a_img = np.zeros((M, a_stride // 2), dtype="<u2")
        a_img[:, :K] = a
        b_img = np.zeros((N, b_stride // 2), dtype="<u2")
        b_img[:, :K] = b.T
        one = int(np.array([1.0], np.float32).view(np.int32)[0])
        recs = D.param_records(0, one, 0, 0)
        job = 1
        a_sp, b_sp, p_sp, c_sp = 0, 0x800, 0xC00, 0x1000
        loads = []
        for data, spad, chan in ((a_img.tobytes(), a_sp, 0), (b_img.tobytes(), b_sp, 1),
                                 (recs * N, p_sp, 2)):
            loads.append(D.dma(job, chan, "rd", self.builder.put(data), spad, len(data)))
        mm = D.matmul(job, a_sp, b_sp, c_sp, p_sp, M, N, K, a_stride, b_stride, 16,
                      a_signed=False, b_signed=False, in_fmt="bf16", out_fmt="fp32",
                      bias=False, fence=True)
        c_mem = self.builder.alloc(16 * M)
        out = D.dma(job, 3, "wr", c_mem, c_sp, 16 * M, fence=True)
        descs, rec = self.builder.job(job, loads + [mm, out])
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(rec, job, D.ST_OK)
        self.check_memory("memory after the order test")
        got = np.frombuffer(self.mem.read_bytes(c_mem, 16 * M), "<u4").reshape(M, N)
        eo, seq = order_sums(a, b)
        self.sb.expect(int(eo[0, 0]) == 0x3F800002, f"directed E/O value {int(eo[0, 0]):#x}")
        self.sb.expect(int(seq[0, 0]) == 0x3F800000, f"directed running sum {int(seq[0, 0]):#x}")
        differ = int((eo != seq).sum())
        self.logger.info(f"{differ} of {M * N} outputs differ between the two orders")
        self.sb.expect(differ >= 2, f"only {differ} outputs tell the orders apart")
        bad = np.argwhere(got != eo)
        for m, n in bad[:8]:
            self.logger.error(f"row {m} column {n}: device {int(got[m, n]):#010x}, even/odd "
                              f"order {int(eo[m, n]):#010x}, running sum {int(seq[m, n]):#010x}")
        self.sb.expect(len(bad) == 0, f"{len(bad)} outputs differ from the even/odd order")
