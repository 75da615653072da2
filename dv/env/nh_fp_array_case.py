"""ARRAY commands on the floating-point output path: BF16 inputs, or INT8
inputs with BF16 or FP32 outputs (Descriptors, jobs and numerics, sections
"BF16 accumulation" and "Floating-point output path").

``NhFpArrayCase`` reuses the shapes, convolution geometry, placement rules
and descriptors of ``NhArrayCase`` with two-byte elements for BF16 operands
(every element offset doubled, strides and C_PITCH in bytes), parameter
records of an FP32 scale and an FP32 (BF16 inputs) or INT32 (INT8 inputs)
bias, and OUT_FMT FP32, BF16, INT32 or INT8. Its references are float64
NumPy with the error bound of the specified order, and onnxruntime's FP32
MatMul and Conv on the exactly widened operands (or its INT32 MatMulInteger
and ConvInteger for INT8 inputs); bit-exact results come from the model.
"""

import math

import numpy as np

from env import nh_fp8_out
from env.nh_array_case import NhArrayCase, _round_up
from model import nh_desc, nh_fp, nh_onnx_fp, nh_onnx_ref

U = 2.0**-24
OUT_SIZE = {"int8": 1, "int32": 4, "bf16": 2, "fp32": 4, "e4m3": 1, "e5m2": 1}
FP_OUTS = ("fp32", "bf16", "int32", "int8")


def f32_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def bf16_round(values):
    """BF16 bits of float64 values (via FP32, then round to nearest even)."""
    return nh_fp.fp32_to_bf16(f32_bits(values))


class NhFpArrayCase(NhArrayCase):
    """One ARRAY command on the floating-point path (see the module text)."""

    # ------------------------------------------------------------ parameters
    @staticmethod
    def fp_params(kind, rng, cfg, in_fmt="bf16", limits=None, **fields):
        """Random choices: shapes as ``NhArrayCase.random_params``, an
        OUT_FMT of the floating-point path, and for BF16 inputs no zero
        points or signedness. A halo inserted by the DMA needs the pixel
        (2C bytes for BF16) to be a multiple of 8 bytes."""
        p = NhArrayCase.random_params(kind, rng, cfg, limits)
        p["in_fmt"] = in_fmt
        outs = FP_OUTS if in_fmt == "bf16" else ("fp32", "bf16")
        p["out_fmt"] = str(rng.choice(outs))
        if in_fmt == "bf16":
            p.update(a_signed=False, b_signed=False, a_zp=0)
            if kind != "matmul" and p["halo_dma"]:
                p["c"] = int(rng.choice([4, 8]))
                if kind == "dwconv":
                    p["n"] = p["c"]
        p["exp_spread"] = 3
        p.update(fields)
        if kind == "dwconv":
            p["n"] = p["c"]
            p["b_kmajor"] = False
        elem = 2 if p["in_fmt"] == "bf16" else 1
        if kind != "matmul":
            if p["halo_dma"] and (elem * p["c"]) % 8:
                raise ValueError("a halo inserted by the DMA needs 8-byte pixels")
            pt, pb, pl, pr = p["pad"]
            p["h"] = max(p["h"], (p["kh"] - 1) * p["dh"] + 1 - pt - pb, 1)
            p["w"] = max(p["w"], (p["kw"] - 1) * p["dw"] + 1 - pl - pr, 1)
        if p["out_fmt"] != "int8":
            p["clip"] = None
        elif p.get("clip") is None and rng.integers(0, 3) == 0:
            lo, hi = (-100, 90) if p["out_signed"] else (20, 230)
            p["clip"] = (int(rng.integers(lo, lo + 40)), int(rng.integers(hi - 40, hi)))
        return p

    @property
    def bf16_in(self):
        return self.p["in_fmt"] == "bf16"

    @property
    def elem(self):
        return 2 if self.bf16_in else 1

    # ------------------------------------------------------------ operands
    def _bf16(self, shape):
        """Random BF16 values: a normal significand and an exponent spread of
        +-exp_spread octaves."""
        spread = self.p.get("exp_spread", 3)
        vals = self.rng.normal(size=shape) * np.exp2(self.rng.integers(-spread, spread + 1,
                                                                       size=shape))
        return bf16_round(vals)

    def _make_operands(self):
        p = self.p
        if not self.bf16_in:
            super()._make_operands()
            self._fp_records()
            return
        n = p["n"]
        if self.kind == "matmul":
            self.a = self._bf16((p["m"], p["k"]))
            self.b = self._bf16((p["k"], p["n"]))
        else:
            pt, pb, pl, pr = p.get("pad", (0, 0, 0, 0))
            self.hp = p["h"] + pt + pb
            self.wp = p["w"] + pl + pr
            self.oh = (self.hp - (p["kh"] - 1) * p["dh"] - 1) // p["sh"] + 1
            self.ow = (self.wp - (p["kw"] - 1) * p["dw"] - 1) // p["sw"] + 1
            self.x = self._bf16((p["batch"], p["h"], p["w"], p["c"]))
            self.xp = np.zeros((p["batch"], self.hp, self.wp, p["c"]), dtype=np.uint16)
            self.xp[:, pt:pt + p["h"], pl:pl + p["w"], :] = self.x
            if self.kind == "conv":
                self.wt = self._bf16((n, p["kh"], p["kw"], p["c"]))
            else:
                self.wt = self._bf16((p["kh"], p["kw"], p["c"]))
        self.b_zp = np.zeros(n, dtype=np.int64)
        self._fp_records()

    def _fp_records(self):
        """FP32 scale per column (and FP32 bias for BF16 inputs) sized so that
        INT8 outputs mostly land inside the output range; a random shift byte
        that the floating-point path ignores."""
        p = self.p
        n = p["n"]
        mag = np.maximum(np.abs(self.f64_acc()).max(axis=0), 1e-3)
        if nh_fp8_out.is_fp8_out(p["out_fmt"]):
            self._fp8_out_records(mag)
            return
        if p["out_fmt"] in ("int8", "int32"):
            target = 60.0 if p["out_fmt"] == "int8" else 1e4
            scale = target / mag * self.rng.uniform(0.5, 2.0, size=n)
        else:
            scale = np.exp2(self.rng.integers(-6, 7, size=n)) * self.rng.uniform(0.5, 1.5, size=n)
        scale *= np.where(self.rng.integers(0, 5, size=n) == 0, -1.0, 1.0)
        self.scale_bits = f32_bits(scale)
        if self.bf16_in:
            self.bias_bits = f32_bits(self.rng.normal(size=n) * mag * 0.3)
        self.shift_byte = self.rng.integers(0, 256, size=n)

    def _fp8_out_records(self, mag):
        """Records of an FP8 output: per column a range for the largest
        ``|v|``, chosen in turn: four times the largest finite value (many
        results saturate), just below it, around the smallest normal (the
        subnormal results and the results that round to zero) and around 1;
        a power-of-two scale in most columns and a power-of-two bias (BF16
        and FP8 inputs), so that results keep few significant bits and
        some land on rounding ties; a few negative scales; the shift byte
        random (ignored)."""
        p = self.p
        n = p["n"]
        fmt = p["out_fmt"]
        top = nh_fp8_out.FP8_MAX[fmt]
        tiny = 2.0**nh_fp8_out.FP8_EMIN[fmt]
        first = int(self.rng.integers(0, 4))
        regimes = [(first + c) % 4 for c in range(n)]
        target = np.array([(4 * top, 0.8 * top, 2 * tiny, 2.0)[r] for r in regimes])
        target *= self.rng.uniform(0.7, 1.4, size=n)
        scale = target / mag
        exact = self.rng.integers(0, 4, size=n) != 0
        scale = np.where(exact, np.exp2(np.round(np.log2(scale))), scale)
        scale *= np.where(self.rng.integers(0, 5, size=n) == 0, -1.0, 1.0)
        self.scale_bits = f32_bits(scale)
        if self.bf16_in:
            b = self.rng.normal(size=n) * mag * 0.3
            b = np.where(np.abs(b) > 0, np.sign(b) * np.exp2(np.round(np.log2(np.abs(b)))), 0.0)
            self.bias_bits = f32_bits(b)
        self.shift_byte = self.rng.integers(0, 256, size=n)

    # ------------------------------------------------------------ references
    def f64_operands(self):
        """Operand values as float64: (A [M, K'], B [K', N]) for MATMUL and
        CONV (im2col), (patches [M, T, C], w [T, C]) for DWCONV; INT8
        operands minus their zero points."""
        p = self.p
        if self.bf16_in:
            conv = self._operand_f64
            zp_a, zp_b = 0.0, np.zeros(p["n"])
        else:
            conv = lambda vals: np.asarray(vals, dtype=np.float64)
            zp_a, zp_b = float(p["a_zp"]), self.b_zp.astype(np.float64)
        if self.kind == "matmul":
            return conv(self.a) - zp_a, conv(self.b) - zp_b[None, :]
        xs = conv(self.xp) - zp_a
        taps = [(ky, kx) for ky in range(p["kh"]) for kx in range(p["kw"])]
        patches = np.zeros((p["batch"], self.oh, self.ow, len(taps), p["c"]))
        for t, (ky, kx) in enumerate(taps):
            ys = ky * p["dh"] + p["sh"] * np.arange(self.oh)
            xs_ = kx * p["dw"] + p["sw"] * np.arange(self.ow)
            patches[:, :, :, t, :] = xs[:, ys][:, :, xs_]
        patches = patches.reshape(-1, len(taps), p["c"])
        if self.kind == "conv":
            w = conv(self.wt).reshape(p["n"], -1).T - zp_b[None, :]
            return patches.reshape(patches.shape[0], -1), w
        return patches, conv(self.wt).reshape(len(taps), p["c"]) - zp_b[None, :]

    def _operand_f64(self, bits):
        """float64 values of floating-point operand elements (BF16 bits)."""
        return nh_fp.to_f64(nh_fp.bf16_to_fp32(bits))

    def _operand_f32(self, bits):
        """float32 values of floating-point operand elements for onnxruntime
        (BF16 widened exactly)."""
        return nh_onnx_fp.widen_bf16(bits)

    def f64_acc(self, absolute=False):
        a, b = self.f64_operands()
        if absolute:
            a, b = np.abs(a), np.abs(b)
        if self.kind == "dwconv":
            return np.einsum("mtc,tc->mc", a, b)
        return a @ b

    def k_terms(self):
        p = self.p
        if self.kind == "matmul":
            return p["k"]
        return p["kh"] * p["kw"] * (p["c"] if self.kind == "conv" else 1)

    def reference(self, onnx=False):
        """(v, bound) [M, N]: the exact (float64) or onnxruntime value of
        ``v`` before the output conversion, and a bound on the device's
        deviation from it."""
        p = self.p
        scale = nh_fp.to_f64(self.scale_bits)[None, :]
        if self.bf16_in:
            bias = nh_fp.to_f64(self.bias_bits)[None, :] if p["bias"] else 0.0
            terms = self.f64_acc(absolute=True)
            nk = (self.k_terms() + 1) // 2 + 1
            acc = self.onnx_acc() if onnx else self.f64_acc()
            err = (nk + 2) * U * (terms + np.abs(bias))
            if onnx:
                err = err + self.k_terms() * U * terms  # onnxruntime's own order
            err = err + 2.0**-100
        else:
            acc = self.onnx_acc() if onnx else self.f64_acc()
            bias = self.bias_v[None, :].astype(np.float64) if p["bias"] else 0.0
            s = acc + bias
            s = (s + 2.0**31) % 2.0**32 - 2.0**31  # wrap32 of the exact sum
            acc, bias = s, 0.0
            err = U * np.abs(s)
        v = (acc + bias) * scale
        bound = np.abs(scale) * err + U * np.abs(v) * 1.01
        return v, bound

    def onnx_acc(self):
        p = self.p
        if not self.bf16_in:
            if self.kind == "matmul":
                acc = nh_onnx_ref.matmul_integer(self.a, self.b, p["a_zp"], self.b_zp)
            elif self.kind == "conv":
                acc = nh_onnx_ref.conv_integer(self.xp, self.wt, p["a_zp"], self.b_zp,
                                               (p["sh"], p["sw"]), (p["dh"], p["dw"]))
            else:
                acc = nh_onnx_ref.dwconv_integer(self.xp, self.wt, p["a_zp"], self.b_zp,
                                                 (p["sh"], p["sw"]), (p["dh"], p["dw"]))
            return np.asarray(acc, dtype=np.float64).reshape(self.m_rows, p["n"])
        w = self._operand_f32
        if self.kind == "matmul":
            acc = nh_onnx_fp.matmul_f32(w(self.a), w(self.b))
        elif self.kind == "conv":
            acc = nh_onnx_fp.conv_f32(w(self.xp), w(self.wt), (p["sh"], p["sw"]),
                                      (p["dh"], p["dw"]))
        else:
            acc = nh_onnx_fp.dwconv_f32(w(self.xp), w(self.wt), (p["sh"], p["sw"]),
                                        (p["dh"], p["dw"]))
        return np.asarray(acc, dtype=np.float64).reshape(self.m_rows, p["n"])

    def decode_output(self, raw):
        """Stored output [M, N] as float64."""
        p = self.p
        data = np.frombuffer(bytes(raw), dtype=np.uint8)
        fmt = p["out_fmt"]
        if fmt == "fp32":
            vals = nh_fp.to_f64(data.view("<u4"))
        elif fmt == "bf16":
            vals = nh_fp.to_f64(nh_fp.bf16_to_fp32(data.view("<u2")))
        elif fmt == "int32":
            vals = data.view("<i4").astype(np.float64)
        elif nh_fp8_out.is_fp8_out(fmt):
            vals = nh_fp8_out.fp8_out_values(data, fmt)
        else:
            vals = (data.view(np.int8) if p["out_signed"] else data).astype(np.float64)
        return vals.reshape(self.m_rows, p["n"])

    def expected_range(self, v, bound):
        """[lo, hi] of each stored value given the reference and its bound,
        through the output conversion (rounding, saturation, clip)."""
        p = self.p
        fmt = p["out_fmt"]
        lo, hi = v - bound, v + bound
        if fmt == "fp32":
            return lo, hi
        if fmt == "bf16":
            return lo - 2.0**-8 * np.abs(lo), hi + 2.0**-8 * np.abs(hi)
        if nh_fp8_out.is_fp8_out(fmt):
            return nh_fp8_out.fp8_out_range(lo, hi, fmt)
        lo, hi = np.floor(lo - 0.5), np.ceil(hi + 0.5)
        lo = np.clip(lo, -2.0**31, 2.0**31 - 1)
        hi = np.clip(hi, -2.0**31, 2.0**31 - 1)
        if fmt == "int32":
            return lo, hi
        zp = p["out_zp"]
        r_lo, r_hi = (-128, 127) if p["out_signed"] else (0, 255)
        lo, hi = np.clip(lo + zp, r_lo, r_hi), np.clip(hi + zp, r_lo, r_hi)
        if p["clip"] is not None:
            c_lo, c_hi = p["clip"]
            lo = np.minimum(np.maximum(lo, c_lo), c_hi)
            hi = np.minimum(np.maximum(hi, c_lo), c_hi)
        return lo, hi

    def check_output(self, raw, onnx=False, mask=None):
        """Number of stored values outside the reference's range (an FP8
        output: a NaN is outside every finite range); ``mask``: None or the
        boolean [M, N] of the results to count."""
        got = self.decode_output(raw)
        v, bound = self.reference(onnx)
        lo, hi = self.expected_range(v, bound)
        bad = (got < lo) | (got > hi)
        if nh_fp8_out.is_fp8_out(self.p["out_fmt"]):
            bad |= np.isnan(got)
        if mask is not None:
            bad &= mask
        return int(bad.sum())

    # ------------------------------------------------------------ placement
    def out_width(self):
        return self.p["n"] * OUT_SIZE[self.p["out_fmt"]]

    def _img(self, shape):
        return np.zeros(shape, dtype=np.uint16 if self.bf16_in else np.uint8)

    def _bytes(self, values):
        return values.astype("<u2") if self.bf16_in else values.view(np.uint8)

    def place(self, builder, spad_base, spad_bytes, skew=None):
        if not self.bf16_in:
            return self._place_records(builder, spad_base, spad_bytes, skew, int8=True)
        return self._place_records(builder, spad_base, spad_bytes, skew, int8=False)

    def _place_records(self, builder, spad_base, spad_bytes, skew, int8):
        p = self.p
        spad = [spad_base]
        skews = dict(self.skew if skew is None else skew)
        order = ["a", "b", "p", "c"]
        el = self.elem

        def salloc(nbytes):
            name = order.pop(0)
            addr = _round_up(spad[0], 64) + int(skews.get(name, 0))
            spad[0] = addr + int(nbytes)
            if spad[0] > spad_bytes:
                raise ValueError("case does not fit the scratchpad")
            return addr

        self.loads = []
        if self.kind == "matmul":
            a = self.a if not int8 else self.a.view(np.uint8)
            b = self.b if not int8 else self.b.view(np.uint8)
            if p["a_kmajor"]:
                self.a_stride = _round_up(el * p["m"], 8)
                img = self._img((p["k"], self.a_stride // el))
                img[:, :p["m"]] = a.T
            else:
                self.a_stride = _round_up(el * p["k"], 8)
                img = self._img((p["m"], self.a_stride // el))
                img[:, :p["k"]] = a
            self._load_img(builder, img, salloc, "a")
            if p["b_kmajor"]:
                self.b_stride = _round_up(el * p["n"], 8)
                img = self._img((p["k"], self.b_stride // el))
                img[:, :p["n"]] = b
            else:
                self.b_stride = _round_up(el * p["k"], 8)
                img = self._img((p["n"], self.b_stride // el))
                img[:, :p["k"]] = b.T
            self._load_img(builder, img, salloc, "b")
        else:
            self._place_fp_conv(builder, salloc, int8)
        to_i32 = lambda u: int(u) - (1 << 32) if int(u) >= (1 << 31) else int(u)
        bias = self.bias_v.tolist() if int8 else [to_i32(b) for b in self.bias_bits]
        recs = nh_desc.param_records(bias, [to_i32(s) for s in self.scale_bits],
                                     [int(s) for s in self.shift_byte], self.b_zp.tolist())
        self._load(builder, np.frombuffer(recs, dtype=np.uint8).reshape(1, -1), salloc, "p")
        self.c_stride = _round_up(self.out_width(), 8)
        self.c_spad = salloc(self.m_rows * self.c_stride)
        self.c_mem = builder.alloc(self.m_rows * self.out_width())
        return spad[0]

    def _load_img(self, builder, img, salloc, name):
        raw = np.ascontiguousarray(self._bytes(img)).view(np.uint8)
        self._load(builder, raw.reshape(img.shape[0], -1), salloc, name)

    def _place_fp_conv(self, builder, salloc, int8):
        p = self.p
        el = self.elem
        pt, pb, pl, pr = p.get("pad", (0, 0, 0, 0))
        x = self.x.view(np.uint8) if int8 else self.x
        if p["halo_dma"]:
            self.c_pitch = el * p["c"]
            row = p["w"] * self.c_pitch
            mem = builder.put(np.ascontiguousarray(self._bytes(x)).tobytes())
            self.a_stride = self.wp * self.c_pitch
            self.img_stride = self.hp * self.a_stride
            spad = salloc(p["batch"] * self.img_stride)
            self.a_spad = spad
            pad_byte = p["a_zp"] & 0xFF if int8 else 0
            self.loads.append(dict(
                mem=mem, spad=spad, row_bytes=row, rows=p["h"], planes=p["batch"],
                mem_rs=row, mem_ps=p["h"] * row, spad_rs=self.a_stride,
                spad_ps=self.img_stride, pad=(pt, pb, pl * self.c_pitch, pr * self.c_pitch),
                pad_byte=pad_byte))  # yapf: disable
        else:
            self.c_pitch = _round_up(el * p["c"], 8)
            img = self._img((p["batch"], self.hp, self.wp, self.c_pitch // el))
            img[..., :p["c"]] = self.xp.view(np.uint8) if int8 else self.xp
            self.a_stride = self.wp * self.c_pitch
            self.img_stride = self.hp * self.a_stride
            self._load_img(builder, img.reshape(p["batch"] * self.hp, -1), salloc, "a")
        wt = self.wt.view(np.uint8) if int8 else self.wt
        taps = p["kh"] * p["kw"]
        pe = self.c_pitch // el  # pixel pitch in elements
        if self.kind == "conv":
            if p["b_kmajor"]:
                self.b_stride = _round_up(el * p["n"], 8)
                img = self._img((taps * pe, self.b_stride // el))
                w = wt.reshape(p["n"], taps, p["c"])
                for t in range(taps):
                    img[t * pe:t * pe + p["c"], :p["n"]] = w[:, t, :].T
            else:
                self.b_stride = taps * self.c_pitch
                img = self._img((p["n"], taps, pe))
                img[:, :, :p["c"]] = wt.reshape(p["n"], taps, p["c"])
                img = img.reshape(p["n"], -1)
        else:
            self.b_stride = _round_up(el * p["c"], 8)
            img = self._img((taps, self.b_stride // el))
            img[:, :p["c"]] = wt.reshape(taps, p["c"])
        self._load_img(builder, img, salloc, "b")

    # ------------------------------------------------------------ descriptors
    def array_descriptor(self, job, **hdr):
        desc = super().array_descriptor(job, **hdr)
        words = nh_desc.words_of(desc)
        code = nh_desc.FMT_BF16 if self.bf16_in else nh_desc.FMT_INT8
        nh_desc.set_field(words, nh_desc.AR_FLAGS_WORD, nh_desc.AR_IN_FMT, code, "in_fmt")
        return nh_desc.raw(words)

    def describe(self):
        return "fp " + super().describe()


def bf16_values(rng, shape, spread=3):
    """Random BF16 bit patterns (module helper for directed tests)."""
    vals = rng.normal(size=shape) * np.exp2(rng.integers(-spread, spread + 1, size=shape))
    return bf16_round(vals)


def ceil_half(k):
    return int(math.ceil(k / 2))
