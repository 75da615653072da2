"""The FP8 output conversion of the lanes over a sweep of FP32 values
(VEC CVT from FP32 to FP8 E4M3 and E5M2) against the conversion rules.

Descriptors, jobs and numerics, "Floating-point conventions" (FP32 to FP8)
and "FP8 outputs": the lanes' one conversion serves the drain and the VEC
items, so a CVT from FP32 shows it on chosen values. The sweep: both
signs, every FP32 exponent from 2^-18 to 2^17 (below half the smallest
E5M2 subnormal to above the largest E5M2 value) and every value of the
seven mantissa bits next to the exponent (which hold the kept mantissa
bits, the guard bit and the first sticky bits of every rounding of both
formats, subnormal results included), each with the low 16 bits zero (so
exact ties occur) and with bit 0 set (the sticky bit alone: just above a
tie); then zeros, FP32 subnormals, the largest finite FP32 values,
infinities and NaNs of both signs with payloads. Jobs of ``CHUNK`` values:
a DMA of the FP32 values, FENCE, a CVT to E4M3 and a CVT to E5M2 (OUT_ZP
and OUT_SIGNED set, ignored), a fenced DMA of both outputs. Checks: each
job's record and the memory image against the model bit for bit, and every
stored code against the table conversion of the model's self-tests (an
evaluation of the rules that is not the model's) of the FP32 input value.
"""

import numpy as np
import pyuvm

from env import nh_fp8_out
from env.nh_vec_test import NhVecTest
from model import nh_desc as D
from model import nh_vec as V

CONFIGS = ("smallcell", "macrocell")
SEED_FP8_OUT_SWEEP = 0xF85E
COLS = 256
SPECIALS = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00400000, 0x7F7FFFFF,
            0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001,
            0xFFA5A5A5, 0x7FFFFFFF]


def sweep_values():
    """The FP32 bit patterns of the sweep (module text), a multiple of COLS
    long (the last row completed with zeros)."""
    sign = np.array([0, 1], np.uint32)[:, None, None, None]
    exp = np.arange(127 - 18, 127 + 18, dtype=np.uint32)[None, :, None, None]
    man = np.arange(128, dtype=np.uint32)[None, None, :, None]
    low = np.array([0x0000, 0x0001], np.uint32)[None, None, None, :]
    bits = (sign << 31) | (exp << 23) | (man << 16) | low
    vals = np.concatenate([bits.reshape(-1), np.array(SPECIALS, np.uint32)])
    pad = (-vals.size) % COLS
    return np.concatenate([vals, np.zeros(pad, np.uint32)])


@pyuvm.test()
class TestFp8OutSweep(NhVecTest):
    """The lanes' FP32-to-FP8 conversion over a value sweep."""

    SEED = SEED_FP8_OUT_SWEEP
    CYCLE_LIMIT = 2_000_000

    async def body(self):
        vals = sweep_values()
        chunk = 2048 if self.cfg.name == "smallcell" else 8192
        rows = chunk // COLS
        a_sp, e4_sp = 0, 4 * chunk
        e5_sp = e4_sp + chunk
        bad = {fmt: 0 for fmt in nh_fp8_out.FP8_OUTS}
        for n, start in enumerate(range(0, vals.size, chunk)):
            job = 1 + n
            part = vals[start:start + chunk]
            r = part.size // COLS
            body = [self.load(job, part.astype("<u4").tobytes(), a_sp), D.fence(job)]
            for fmt, c_sp in (("e4m3", e4_sp), ("e5m2", e5_sp)):
                body.append(V.vec(job, "cvt", r, COLS, a_sp, 4 * COLS, c_sp, COLS,
                                  a_fmt="fp32", out_fmt=fmt, out_zp=0x33, out_signed=True))
            store, mem = self.store(job, e4_sp, 2 * chunk, fence=True)
            await self.run_job(job, body + [store], f"memory after sweep job {job}")
            for fmt, off in (("e4m3", 0), ("e5m2", chunk)):
                got = np.frombuffer(self.mem.read_bytes(mem + off, r * COLS), np.uint8)
                want = nh_fp8_out.table_codes(part, fmt)
                wrong = np.flatnonzero(got != want)
                bad[fmt] += wrong.size
                for i in wrong[:4]:
                    self.logger.error(f"{fmt}: FP32 {int(part[i]):#010x} stored "
                                      f"{int(got[i]):#04x}, expected {int(want[i]):#04x}")
        self.logger.info(f"{vals.size} FP32 values in jobs of {rows} rows of {COLS}: "
                         f"wrong codes {bad}")
        for fmt, count in bad.items():
            self.sb.expect(count == 0, f"{fmt}: {count} codes differ from the conversion rules")
        ties = {fmt: int(nh_fp8_out.fp8_out_classes_mask(vals, fmt).sum())
                for fmt in nh_fp8_out.FP8_OUTS}
        self.logger.info(f"rounding ties in the sweep: {ties}")
        self.sb.expect(all(ties.values()), "the sweep holds no rounding tie")
