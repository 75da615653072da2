"""Every VEC operation and element format against the model.

One job loads the function-table image (all four regions) and operand
tensors of ROWS = 3 rows of COLS = 3 * VEC_LANES + 1 elements (a partial
last vector) in FP32, BF16, INT8 (signed and unsigned) and INT32, then
runs, each into its own output tensor: CVT from each of the four formats to
each of the four; ADD with a tensor B and MUL with a row-broadcast B in
mixed formats; AFFINE with a scalar scale and bias and an FP32 clip, and
with per-column pairs and a transposed store; REQUANT with byte clip bounds
in both output signednesses; EXP, GELU, SILU, RECIP and RSQRT (negative
and zero inputs included); RMAX, RSUM (transposed), SOFTMAX and LAYERNORM.
A fenced DMA writes every output back. The completion record and the whole
memory image must match the model bit for bit (Descriptors, jobs and
numerics, "VECTOR commands", "Function table", "Vector numerics"); the
model's function values are checked against float64 within the
specification's bounds by the model self-tests.
"""

import numpy as np
import pyuvm

from env.nh_vec_test import NhVecTest
from model import nh_desc as D
from model import nh_vec as V

CONFIGS = ("smallcell", "macrocell")
SEED_VEC_OPS = 0x7E0A
ROWS = 3
FMTS = ("fp32", "bf16", "int8", "int32")
SIZE = {"fp32": 4, "bf16": 2, "int8": 1, "int32": 4}


def _round8(n):
    return -(-int(n) // 8) * 8


@pyuvm.test()
class TestVecOps(NhVecTest):
    """VEC operations and formats, bit for bit against the model."""

    SEED = SEED_VEC_OPS
    CYCLE_LIMIT = 400_000
    RING_SIZES = (64, 16)

    def alloc(self, nbytes):
        addr = self._next
        self._next = _round8(addr + nbytes)
        return addr

    def tensor(self, fmt, signed=True, positive=False):
        """Random operand data of ROWS x COLS elements: (bytes, stride)."""
        cols = self.cols
        stride = _round8(cols * SIZE[fmt])
        if fmt == "fp32":
            vals = self.fp32_values((ROWS, cols))
            if positive:
                vals = np.abs(vals)
            raw = vals.view(np.uint8)
        elif fmt == "bf16":
            vals = self.fp32_values((ROWS, cols))
            raw = (vals.view(np.uint32) >> 16).astype("<u2").view(np.uint8)
        elif fmt == "int8":
            lo, hi = (-128, 128) if signed else (0, 256)
            raw = self.rng.integers(lo, hi, size=(ROWS, cols)).astype(np.uint8 if not signed
                                                                        else np.int8)
            raw = raw.view(np.uint8)
        else:
            raw = self.rng.integers(-(1 << 31), 1 << 31, size=(ROWS, cols),
                                    dtype=np.int64).astype("<i4").view(np.uint8)
        img = np.zeros((ROWS, stride), dtype=np.uint8)
        img[:, :raw.shape[1]] = raw.reshape(ROWS, -1)
        return img.tobytes(), stride

    async def body(self):
        job = 1
        lanes = self.cfg.vec_lanes
        self.cols = cols = 3 * lanes + 1
        self._next = 0
        body = []
        table = self.alloc(8 * D.FTAB_WORDS)
        body += self.table_load(job, table)
        inputs = {}
        for name, fmt, kw in (("f", "fp32", {}), ("h", "bf16", {}), ("i8", "int8", {}),
                              ("u8", "int8", {"signed": False}), ("i32", "int32", {}),
                              ("g", "fp32", {}), ("pos", "fp32", {"positive": True})):
            data, stride = self.tensor(fmt, **kw)
            addr = self.alloc(len(data))
            body.append(self.load(job, data, addr, chan=len(inputs) % 3))
            inputs[name] = (addr, stride, fmt)
        # Per-column FP32 pairs (AFFINE scale and bias, LAYERNORM gamma and beta).
        pairs = self.fp32_values((cols, 2), spread=1)
        p_pairs = self.alloc(8 * cols)
        body.append(self.load(job, pairs.tobytes(), p_pairs, chan=1))
        # REQUANT records: bias, Q31 multiplier, shift.
        recs = D.param_records(self.rng.integers(-1000, 1000, size=cols).tolist(),
                               self.rng.integers(1 << 29, (1 << 31) - 1, size=cols).tolist(),
                               self.rng.integers(20, 32, size=cols).tolist(), 0)
        p_recs = self.alloc(len(recs))
        body.append(self.load(job, recs, p_recs, chan=2))
        body.append(D.fence(job))
        out_lo = self._next
        ops = []

        def out(fmt, transpose=False, rows=ROWS, ncols=cols):
            if transpose:
                stride = _round8(rows * SIZE[fmt])
                return self.alloc(ncols * stride), stride
            stride = _round8(ncols * SIZE[fmt])
            return self.alloc(rows * stride), stride

        def vec(op, a, out_fmt, transpose=False, red=False, **kw):
            a_addr, a_stride, a_fmt = inputs[a]
            c_addr, c_stride = out(out_fmt, transpose, ncols=1 if red else cols)
            kw.setdefault("a_signed", a != "u8")
            ops.append(V.vec(job, op, ROWS, cols, a_addr, a_stride, c_addr, c_stride,
                             a_fmt=a_fmt, out_fmt=out_fmt, transpose=transpose, **kw))

        for a in ("f", "h", "i8", "u8", "i32"):
            for out_fmt in FMTS:
                vec("cvt", a, out_fmt, out_signed=out_fmt == "int8" and a != "u8", out_zp=5)
        for a, b, out_fmt, mode in (("f", "h", "fp32", "tensor"), ("i8", "f", "bf16", "tensor"),
                                    ("h", "i32", "fp32", "row"), ("f", "g", "int8", "row")):
            b_addr, b_stride, b_fmt = inputs[b]
            vec("add" if mode == "tensor" else "mul", a, out_fmt, b=b_addr, b_stride=b_stride,
                b_fmt=b_fmt, b_mode=mode, b_signed=True, out_zp=0x80, out_signed=False)
        vec("affine", "f", "fp32", scale=0.75, bias=-0.5, clip=(-2.0, 3.0))
        vec("affine", "h", "bf16", transpose=True, pcol=True, p=p_pairs)
        vec("requant", "i32", "int8", p=p_recs, out_signed=True, out_zp=-3, qclip=(-100, 90))
        vec("requant", "i32", "int8", p=p_recs, out_signed=False, out_zp=128)
        for op, a, out_fmt in (("exp", "f", "fp32"), ("gelu", "h", "bf16"),
                               ("silu", "f", "bf16"), ("recip", "f", "fp32"),
                               ("rsqrt", "f", "fp32"), ("rsqrt", "pos", "fp32")):
            vec(op, a, out_fmt)
        vec("rmax", "f", "fp32", red=True)
        vec("rsum", "g", "fp32", red=True, transpose=True)
        vec("softmax", "f", "fp32", scale=0.5)
        vec("softmax", "h", "bf16", scale=1.0)
        vec("layernorm", "g", "fp32", p=p_pairs, scale=float(np.float32(1.0 / cols)),
            bias=1e-5)
        out_hi = self._next
        self.sb.expect(out_hi <= self.cfg.spad_bytes, "the tensors do not fit the scratchpad")
        store, _ = self.store(job, out_lo, out_hi - out_lo, fence=True)
        self.logger.info(f"{len(ops)} VEC commands, outputs {out_hi - out_lo} bytes")
        await self.run_job(job, body + ops + [store], "memory after the VEC operations")
        sts = [e.status for e in self.model.log if e.op == "VEC"]
        self.sb.expect(sts == [D.ST_OK] * len(ops), f"model statuses {sts}")
