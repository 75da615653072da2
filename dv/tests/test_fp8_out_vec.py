"""Every VEC operation with an FP8 E4M3 or E5M2 output (OUT_F8) against the
model and the conversion rules.

Descriptors, jobs and numerics, "VECTOR commands" and "FP8 outputs": with
OUT_F8 (header w1 bit 7) a VEC's OUT_FMT 0 is FP8 E4M3 and 1 FP8 E5M2 for
CVT, ADD, MUL, AFFINE, EXP, GELU, SILU, RECIP, RSQRT, RMAX, RSUM, SOFTMAX
and LAYERNORM, with every A_FMT, B_FMT and B_MODE and with TRANSPOSE; the
output stage stores ``fp8(t)`` of its FP32 ``t`` after the FP32 clip, one
byte per element at the addresses of INT8 C; OUT_ZP and OUT_SIGNED are
ignored.

Two jobs, one per FP8 format, each: the function-table image (all four
regions), operand tensors of ROWS = 3 rows of COLS = 3 * VEC_LANES + 1
elements (a partial last vector) in FP32 (exponents from 2^-24 to 2^20,
so that the results cover both formats' subnormals, ranges and
saturation, with NaN, both infinities, both zeros, an FP32 subnormal and
values on rounding ties of both formats placed in row 0), BF16, INT8
(signed and unsigned) and INT32, per-column FP32 pairs, and a tensor of 8
rows of 2 * VEC_LANES FP32 elements (whole vectors: the transposed store's
whole-word path). Then every operation of the list with the job's FP8
output, each followed by its FP32 twin (the same VEC with OUT_FMT FP32):
CVT from each input format, ADD with a tensor B and MUL with a
row-broadcast B in mixed formats, AFFINE with a scalar scale and bias and
an FP32 clip and with per-column pairs and TRANSPOSE, EXP, GELU, SILU,
RECIP, RSQRT, RMAX, RSUM (TRANSPOSE), SOFTMAX, LAYERNORM, and transposed
CVTs of the partial and of the whole-vector tensor; OUT_ZP and OUT_SIGNED
set in the FP8 commands. A fenced DMA writes every output back. Checks:
the record and the whole memory image against the model bit for bit, and
every FP8 result against the table conversion of its FP32 twin's stored
value; saturated, subnormal and NaN results must be among them. The
macrocell runs the E5M2 job.
"""

import numpy as np
import pyuvm

from env import nh_fp8_out
from env.nh_vec_test import NhVecTest
from model import nh_desc as D
from model import nh_vec as V

CONFIGS = ("smallcell", "macrocell")
SEED_FP8_OUT_VEC = 0xF87E
ROWS = 3
WIDE_ROWS = 8
SIZE = {"fp32": 4, "bf16": 2, "int8": 1, "int32": 4, "e4m3": 1, "e5m2": 1}
# Row-0 values of the FP32 tensor: specials and rounding boundaries.
EDGE_F32 = [np.nan, np.inf, -np.inf, 0.0, -0.0, 1 + 2**-4, 1 + 2**-3, 1 + 3 * 2**-4, 464.0,
            61440.0, 2.0**-10, 2.0**-17, 7.5 * 2.0**-9, 1 + 2**-4 + 2**-20, 1e30]


def _round8(n):
    return -(-int(n) // 8) * 8


@pyuvm.test()
class TestFp8OutVec(NhVecTest):
    """VEC operations with FP8 outputs against the model and the rules."""

    SEED = SEED_FP8_OUT_VEC
    CYCLE_LIMIT = 600_000
    RING_SIZES = (64, 16)

    def alloc(self, nbytes):
        addr = self._next
        self._next = _round8(addr + nbytes)
        return addr

    def tensor(self, fmt, rows, cols, signed=True, wide=False):
        """Random operand data: (bytes, stride)."""
        stride = _round8(cols * SIZE[fmt])
        if fmt == "fp32":
            spread = 20 if wide else 4
            vals = (self.rng.normal(size=(rows, cols))
                    * np.exp2(self.rng.integers(-24 if wide else -spread, spread + 1,
                                                size=(rows, cols)))).astype(np.float32)
            if wide:
                edge = np.array(EDGE_F32, np.float32)[:cols]
                vals[0, :edge.size] = edge
                vals.view(np.uint32)[1, 0] = 0x00000001  # an FP32 subnormal
            raw = vals.view(np.uint8)
        elif fmt == "bf16":
            vals = self.fp32_values((rows, cols), spread=10)
            raw = (vals.view(np.uint32) >> 16).astype("<u2").view(np.uint8)
        elif fmt == "int8":
            lo, hi = (-128, 128) if signed else (0, 256)
            raw = self.rng.integers(lo, hi, size=(rows, cols)).astype(np.int64).astype(
                np.uint8)
        else:
            raw = self.rng.integers(-(1 << 31), 1 << 31, size=(rows, cols),
                                    dtype=np.int64).astype("<i4").view(np.uint8)
        img = np.zeros((rows, stride), dtype=np.uint8)
        img[:, :raw.shape[1]] = raw.reshape(rows, -1)
        return img.tobytes(), stride

    async def body(self):
        totals = {}
        # The macrocell (32 lanes) runs the E5M2 job only.
        fmts = ("e5m2", ) if self.cfg.name == "macrocell" else nh_fp8_out.FP8_OUTS
        for n, fmt in enumerate(fmts):
            nh_fp8_out.add_classes(totals, await self.run_format(1 + n, fmt))
        self.logger.info(f"FP8 VEC results: {totals}")
        for key in ("saturated", "subnormal", "nan", "to_zero"):
            self.sb.expect(totals.get(key, 0) > 0, f"no result in class {key}")

    async def run_format(self, job, fmt):
        lanes = self.cfg.vec_lanes
        cols = 3 * lanes + 1
        wide_cols = 2 * lanes
        self._next = 0
        body = []
        table = self.alloc(8 * D.FTAB_WORDS)
        body += self.table_load(job, table)
        inputs = {}
        for name, tfmt, rows, ncols, kw in (
                ("f", "fp32", ROWS, cols, {"wide": True}), ("h", "bf16", ROWS, cols, {}),
                ("i8", "int8", ROWS, cols, {}), ("u8", "int8", ROWS, cols, {"signed": False}),
                ("i32", "int32", ROWS, cols, {}), ("g", "fp32", ROWS, cols, {}),
                ("w", "fp32", WIDE_ROWS, wide_cols, {"wide": True})):
            data, stride = self.tensor(tfmt, rows, ncols, **kw)
            addr = self.alloc(len(data))
            body.append(self.load(job, data, addr, chan=len(inputs) % 3))
            inputs[name] = (addr, stride, tfmt, rows, ncols)
        pairs = self.fp32_values((cols, 2), spread=3)
        p_pairs = self.alloc(8 * cols)
        body.append(self.load(job, pairs.tobytes(), p_pairs, chan=1))
        body.append(D.fence(job))
        out_lo = self._next
        ops = []
        twins = []  # (fp8 address, fp32 address, rows, cols, stride8, stride32, transposed)

        def vec(op, a, transpose=False, red=False, **kw):
            a_addr, a_stride, a_fmt, rows, ncols = inputs[a]
            oc = 1 if red else ncols
            placed = []
            for out_fmt in (fmt, "fp32"):
                size = SIZE[out_fmt]
                if transpose:
                    stride = _round8(rows * size)
                    addr = self.alloc(oc * stride)
                else:
                    stride = _round8(oc * size)
                    addr = self.alloc(rows * stride)
                extra = dict(out_zp=0x5A, out_signed=True) if out_fmt == fmt else {}
                ops.append(V.vec(job, op, rows, ncols, a_addr, a_stride, addr, stride,
                                 a_fmt=a_fmt, out_fmt=out_fmt, transpose=transpose,
                                 a_signed=a != "u8", **kw, **extra))
                placed.append((addr, stride))
            twins.append((op, placed[0], placed[1], rows, oc, transpose))

        for a in ("f", "h", "i8", "u8", "i32"):
            vec("cvt", a)
        for a, b, mode in (("f", "h", "tensor"), ("i8", "f", "tensor"), ("h", "i32", "row"),
                           ("f", "g", "row")):
            b_addr, b_stride, b_fmt, _, _ = inputs[b]
            vec("add" if mode == "tensor" else "mul", a, b=b_addr, b_stride=b_stride,
                b_fmt=b_fmt, b_mode=mode, b_signed=True)
        vec("affine", "f", scale=0.75, bias=-0.5, clip=(-2.0e4, 3.0e5))
        vec("affine", "h", transpose=True, pcol=True, p=p_pairs)
        for op, a in (("exp", "g"), ("gelu", "h"), ("silu", "f"), ("recip", "f"),
                      ("rsqrt", "g")):
            vec(op, a)
        vec("rmax", "f", red=True)
        vec("rsum", "g", red=True, transpose=True)
        vec("softmax", "g", scale=0.5)
        vec("layernorm", "g", p=p_pairs, scale=float(np.float32(1.0 / cols)), bias=1e-5)
        vec("cvt", "f", transpose=True)
        vec("cvt", "w", transpose=True)
        vec("affine", "w", scale=2.0**-6, bias=0.0)
        out_hi = self._next
        self.sb.expect(out_hi <= self.cfg.spad_bytes, "the tensors do not fit the scratchpad")
        store, mem = self.store(job, out_lo, out_hi - out_lo, fence=True)
        self.logger.info(f"{fmt}: {len(ops)} VEC commands, outputs {out_hi - out_lo} bytes")
        await self.run_job(job, body + ops + [store], f"memory after the {fmt} VEC job")
        sts = [e.status for e in self.model.log if e.op == "VEC"][-len(ops):]
        self.sb.expect(sts == [D.ST_OK] * len(ops), f"model statuses {sts}")
        return self.check_twins(fmt, twins, mem - out_lo)

    def check_twins(self, fmt, twins, base):
        """Every FP8 result against the table conversion of its twin."""
        classes = {}
        for op, (a8, s8), (a32, s32), rows, cols, transpose in twins:
            lines, width = (cols, rows) if transpose else (rows, cols)
            raw8 = np.frombuffer(self.mem.read_bytes(base + a8, lines * s8), np.uint8)
            raw32 = np.frombuffer(self.mem.read_bytes(base + a32, lines * s32), np.uint8)
            got = raw8.reshape(lines, s8)[:, :width]
            v32 = raw32.reshape(lines, s32)[:, :4 * width].copy().view("<u4")
            want = nh_fp8_out.table_codes(v32, fmt)
            bad = int((got != want).sum())
            self.sb.expect(bad == 0, f"{fmt} {op}{' transposed' if transpose else ''}: {bad} "
                           "results differ from the conversion of the FP32 twin")
            if bad:
                i, j = np.argwhere(got != want)[0]
                self.logger.error(f"{fmt} {op}: first at [{i}, {j}]: FP32 "
                                  f"{int(v32[i, j]):#010x}, FP8 {int(got[i, j]):#04x}, "
                                  f"expected {int(want[i, j]):#04x}")
            nh_fp8_out.add_classes(classes, nh_fp8_out.fp8_out_classes(v32, fmt))
        return classes
