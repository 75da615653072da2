"""Random MATMUL, CONV and DWCONV cases: operands, descriptors, references."""

import math

import numpy as np

from model import nh_desc, nh_onnx_ref


def _round_up(value, align):
    return -(-int(value) // align) * align


class NhArrayCase:
    """One ARRAY command with random operands, from memory to memory.

    ``kind`` is 'matmul', 'conv' or 'dwconv'; ``p`` holds the shape and format
    choices (see ``random_params``). ``place(builder, spad_base)`` writes the
    operands and parameter records to memory and allocates their scratchpad
    images from ``spad_base``; ``descriptors(job, ...)`` returns the DMA-in
    commands, the ARRAY command and the DMA-out command of the result (fenced
    by default, or chained by semaphores when ``sems`` is given).
    ``onnx_int32()`` is the independent accumulator reference (onnxruntime)
    with bias added modulo 2^32, for INT32 outputs.

    With ``p["in_fmt"] == "int4"`` the weights are INT4 (-8..7 signed, 0..15
    unsigned) with 4-bit zero points, packed two channels per byte as the
    specification's "INT4 weights" lays them out (the unused high nibble of
    an odd channel count, and bits 7:4 of record byte 9, hold random
    nibbles, which the hardware ignores); the references take the weights
    widened to int8 or uint8.

    Convolution inputs are NHWC. With ``halo_dma`` the memory holds the
    unpadded image and the DMA adds the halo with the input zero point as pad
    byte (C a multiple of 8, so that the pixel pitch equals C); otherwise the
    memory holds the padded image at a pixel pitch rounded up to 8 bytes.
    """

    def __init__(self, kind, rng, p):
        self.kind = kind
        self.rng = rng
        self.p = dict(p)
        self.skew = {}
        self._make_operands()

    # ------------------------------------------------------------ parameters
    @staticmethod
    def random_params(kind, rng, cfg, limits=None):
        """Random shape and format choices within the scratchpad of ``cfg``."""
        lim = {"m": 24, "n": 20, "k": 40, "hw": 9, "c": 16, "batch": 2}
        lim.update(limits or {})
        p = {
            "a_signed": bool(rng.integers(0, 2)),
            "b_signed": bool(rng.integers(0, 2)),
            "out_fmt": "int32" if rng.integers(0, 3) == 0 else "int8",
            "out_signed": bool(rng.integers(0, 2)),
            "bias": bool(rng.integers(0, 4) != 0),
            "b_kmajor": bool(rng.integers(0, 2)),
        }
        p["a_zp"] = int(rng.integers(-128, 128) if p["a_signed"] else rng.integers(0, 256))
        p["out_zp"] = int(rng.integers(-20, 21) if p["out_signed"] else rng.integers(100, 156))
        p["clip"] = None
        if p["out_fmt"] == "int8" and rng.integers(0, 3) == 0:
            lo, hi = (-100, 90) if p["out_signed"] else (20, 230)
            p["clip"] = (int(rng.integers(lo, lo + 40)), int(rng.integers(hi - 40, hi)))
        if kind == "matmul":
            p["m"] = int(rng.integers(1, lim["m"] + 1))
            p["n"] = int(rng.integers(1, lim["n"] + 1))
            p["k"] = int(rng.integers(1, lim["k"] + 1))
            p["a_kmajor"] = bool(rng.integers(0, 2))
        else:
            p["batch"] = int(rng.integers(1, lim["batch"] + 1))
            p["kh"] = int(rng.integers(1, 4))
            p["kw"] = int(rng.integers(1, 4))
            p["sh"] = int(rng.integers(1, 3))
            p["sw"] = int(rng.integers(1, 3))
            p["dh"] = int(rng.integers(1, 3))
            p["dw"] = int(rng.integers(1, 3))
            p["halo_dma"] = bool(rng.integers(0, 3) != 0)
            if kind == "dwconv":
                p["b_kmajor"] = False
                p["c"] = int(rng.choice([8, 16])) if p["halo_dma"] else int(
                    rng.integers(1, lim["c"] + 1))
                p["n"] = p["c"]
            else:
                p["c"] = int(rng.choice([8, 16])) if p["halo_dma"] else int(
                    rng.integers(1, lim["c"] + 1))
                p["n"] = int(rng.integers(1, lim["n"] + 1))
            ext_h = (p["kh"] - 1) * p["dh"] + 1
            ext_w = (p["kw"] - 1) * p["dw"] + 1
            p["pad"] = tuple(int(v) for v in rng.integers(0, 2, size=4))
            p["h"] = int(rng.integers(max(1, ext_h - p["pad"][0] - p["pad"][1]), lim["hw"] + 1))
            p["w"] = int(rng.integers(max(1, ext_w - p["pad"][2] - p["pad"][3]), lim["hw"] + 1))
        return p

    @staticmethod
    def params(kind, rng, cfg, limits=None, **fields):
        """``random_params`` with some choices fixed by ``fields``. For
        convolutions the input height and width are raised where needed so
        that the kernel extent fits the padded input, and a halo inserted by
        the DMA needs C to be a multiple of 8."""
        p = NhArrayCase.random_params(kind, rng, cfg, limits)
        p.update(fields)
        if kind == "dwconv":
            p["n"] = p["c"]
            p["b_kmajor"] = False
        if kind != "matmul":
            if p["halo_dma"] and p["c"] % 8:
                raise ValueError("a halo inserted by the DMA needs C to be a multiple of 8")
            pt, pb, pl, pr = p["pad"]
            p["h"] = max(p["h"], (p["kh"] - 1) * p["dh"] + 1 - pt - pb, 1)
            p["w"] = max(p["w"], (p["kw"] - 1) * p["dw"] + 1 - pl - pr, 1)
        if p["out_fmt"] == "int32":
            p["clip"] = None
        return p

    @staticmethod
    def with_int32(p):
        """The same choices with an INT32 output (no clip, which applies to
        INT8 outputs only)."""
        p = dict(p)
        p["out_fmt"] = "int32"
        p["clip"] = None
        return p

    @property
    def int4(self):
        return self.p.get("in_fmt", "int8") == "int4"

    # ------------------------------------------------------------ operands
    def _weights(self, signed, shape):
        """Weights: INT8 bytes, or INT4 values held in int8/uint8 arrays."""
        if not self.int4:
            return self._int8(signed, shape)
        lo, hi = (-8, 8) if signed else (0, 16)
        return self.rng.integers(lo, hi, size=shape).astype(np.int8 if signed else np.uint8)

    def _packed(self, w, axis_last):
        """``w`` with its channel axis last, packed two per byte (INT4) or as
        bytes (INT8)."""
        if not self.int4:
            return np.ascontiguousarray(w).view(np.uint8)
        return nh_desc.pack_int4(w, fill=int(self.rng.integers(0, 16)))

    def _int8(self, signed, shape):
        lo, hi = (-128, 128) if signed else (0, 256)
        dtype = np.int8 if signed else np.uint8
        return self.rng.integers(lo, hi, size=shape).astype(dtype)

    def _make_operands(self):
        p = self.p
        rng = self.rng
        if self.kind == "matmul":
            self.a = self._int8(p["a_signed"], (p["m"], p["k"]))
            self.b = self._weights(p["b_signed"], (p["k"], p["n"]))
            ksum = p["k"]
        else:
            pt, pb, pl, pr = p.get("pad", (0, 0, 0, 0))
            self.hp = p["h"] + pt + pb
            self.wp = p["w"] + pl + pr
            self.oh = (self.hp - (p["kh"] - 1) * p["dh"] - 1) // p["sh"] + 1
            self.ow = (self.wp - (p["kw"] - 1) * p["dw"] - 1) // p["sw"] + 1
            self.x = self._int8(p["a_signed"], (p["batch"], p["h"], p["w"], p["c"]))
            zp = np.array(p["a_zp"]).astype(self.x.dtype)
            self.xp = np.full((p["batch"], self.hp, self.wp, p["c"]), zp, dtype=self.x.dtype)
            self.xp[:, pt:pt + p["h"], pl:pl + p["w"], :] = self.x
            if self.kind == "conv":
                self.wt = self._weights(p["b_signed"], (p["n"], p["kh"], p["kw"], p["c"]))
                ksum = p["kh"] * p["kw"] * p["c"]
            else:
                self.wt = self._weights(p["b_signed"], (p["kh"], p["kw"], p["c"]))
                ksum = p["kh"] * p["kw"]
        n = p["n"]
        if self.int4:
            self.b_zp = (rng.integers(-8, 8, size=n) if p["b_signed"] else rng.integers(
                0, 16, size=n)).astype(np.int64)
        else:
            self.b_zp = (rng.integers(-128, 128, size=n) if p["b_signed"] else rng.integers(
                0, 256, size=n)).astype(np.int64)
        # Requantization parameters sized from the operand statistics, so that
        # most outputs land inside the output range and some saturate.
        if self.kind == "matmul":
            a_vals, b_cols = self.a, self.b
        elif self.kind == "conv":
            a_vals, b_cols = self.xp, self.wt.reshape(n, -1).T
        else:
            a_vals, b_cols = self.xp, self.wt.reshape(-1, n)
        da = a_vals.astype(np.float64) - p["a_zp"]
        db = b_cols.astype(np.float64) - self.b_zp[None, :]
        mag = (ksum * np.abs(da.mean() * db.mean(axis=0))
               + math.sqrt(ksum) * np.sqrt((da**2).mean() * (db**2).mean(axis=0)))
        mag = np.maximum(mag, 1.0)
        self.bias_v = np.array([int(rng.integers(-int(m), int(m) + 1)) for m in mag],
                               dtype=np.int64)
        self.mult = rng.integers(1 << 29, (1 << 31) - 1, size=n).astype(np.int64)
        base = np.floor(np.log2(mag / 48.0)).astype(np.int64)
        self.shift = np.clip(base + rng.integers(-1, 2, size=n), 0, 31).astype(np.int64)

    @property
    def m_rows(self):
        if self.kind == "matmul":
            return self.p["m"]
        return self.p["batch"] * self.oh * self.ow

    def out_width(self):
        return self.p["n"] * (4 if self.p["out_fmt"] == "int32" else 1)

    # ------------------------------------------------------------ placement
    def place(self, builder, spad_base, spad_bytes, skew=None):
        """Write operands to memory; allocate scratchpad images from
        ``spad_base``. ``skew`` maps an image name ('a', 'b', 'p', 'c') to a
        byte offset (a multiple of 8) added to its 64-byte aligned address,
        to choose the scratchpad banks of an operand (default: the case's
        ``skew`` attribute). Returns the first free scratchpad byte."""
        p = self.p
        spad = [spad_base]
        skews = dict(self.skew if skew is None else skew)
        order = ["a", "b", "p", "c"]

        def salloc(nbytes):
            name = order.pop(0)
            addr = _round_up(spad[0], 64) + int(skews.get(name, 0))
            spad[0] = addr + int(nbytes)
            if spad[0] > spad_bytes:
                raise ValueError("case does not fit the scratchpad")
            return addr

        # DMA loads: dicts of the dma() arguments of each operand image.
        self.loads = []
        if self.kind == "matmul":
            if p["a_kmajor"]:
                self.a_stride = _round_up(p["m"], 8)
                img = np.zeros((p["k"], self.a_stride), dtype=np.uint8)
                img[:, :p["m"]] = self.a.T.view(np.uint8)
            else:
                self.a_stride = _round_up(p["k"], 8)
                img = np.zeros((p["m"], self.a_stride), dtype=np.uint8)
                img[:, :p["k"]] = self.a.view(np.uint8)
            self._load(builder, img, salloc, "a")
            packed = self._packed(self.b, True)  # [K][N bytes]
            cols = packed.shape[1]
            if p["b_kmajor"]:
                self.b_stride = _round_up(cols, 8)
                img = np.zeros((p["k"], self.b_stride), dtype=np.uint8)
                img[:, :cols] = packed
            else:
                self.b_stride = _round_up(p["k"], 8)
                img = np.zeros((cols, self.b_stride), dtype=np.uint8)
                img[:, :p["k"]] = packed.T
            self._load(builder, img, salloc, "b")
        else:
            self._place_conv(builder, salloc)
        recs = nh_desc.param_records(self.bias_v.tolist(), self.mult.tolist(),
                                     self.shift.tolist(), self.b_zp.tolist())
        if self.int4:
            # Bits 7:4 of the 4-bit zero point's byte are ignored: random.
            recs = bytearray(recs)
            for ch in range(p["n"]):
                recs[16 * ch + 9] = (recs[16 * ch + 9] & 15) | (int(self.rng.integers(0, 16)) << 4)
            recs = bytes(recs)
        self._load(builder, np.frombuffer(recs, dtype=np.uint8).reshape(1, -1), salloc, "p")
        self.c_stride = _round_up(self.out_width(), 8)
        self.c_spad = salloc(self.m_rows * self.c_stride)
        self.c_mem = builder.alloc(self.m_rows * self.out_width())
        return spad[0]

    def _load(self, builder, img, salloc, name, pad=None):
        rows, width = img.shape
        mem = builder.put(img.tobytes())
        spad = salloc(rows * width)
        setattr(self, name + "_spad", spad)
        self.loads.append(dict(mem=mem, spad=spad, row_bytes=width, rows=rows, mem_rs=width,
                               spad_rs=width))

    def _place_conv(self, builder, salloc):
        p = self.p
        pt, pb, pl, pr = p.get("pad", (0, 0, 0, 0))
        if p["halo_dma"]:
            self.c_pitch = p["c"]
            row = p["w"] * p["c"]
            mem = builder.put(self.x.view(np.uint8).tobytes())
            self.a_stride = self.wp * self.c_pitch
            self.img_stride = self.hp * self.a_stride
            spad = salloc(p["batch"] * self.img_stride)
            self.a_spad = spad
            self.loads.append(dict(
                mem=mem, spad=spad, row_bytes=row, rows=p["h"], planes=p["batch"],
                mem_rs=row, mem_ps=p["h"] * row, spad_rs=self.a_stride,
                spad_ps=self.img_stride, pad=(pt, pb, pl * p["c"], pr * p["c"]),
                pad_byte=p["a_zp"]))  # yapf: disable
        else:
            self.c_pitch = _round_up(p["c"], 8)
            img = np.zeros((p["batch"], self.hp, self.wp, self.c_pitch), dtype=np.uint8)
            img[..., :p["c"]] = self.xp.view(np.uint8)
            self.a_stride = self.wp * self.c_pitch
            self.img_stride = self.hp * self.a_stride
            self._load(builder, img.reshape(p["batch"] * self.hp, self.a_stride), salloc, "a")
        if self.kind == "conv":
            taps = p["kh"] * p["kw"]
            # [taps][C][N bytes]: the weights of k = (tap, c), channels last.
            packed = self._packed(self.wt.reshape(p["n"], taps, p["c"]).transpose(1, 2, 0), True)
            cols = packed.shape[2]
            if p["b_kmajor"]:
                self.b_stride = _round_up(cols, 8)
                img = np.zeros((taps * self.c_pitch, self.b_stride), dtype=np.uint8)
                for t in range(taps):
                    img[t * self.c_pitch:t * self.c_pitch + p["c"], :cols] = packed[t]
            else:
                self.b_stride = taps * self.c_pitch
                img = np.zeros((cols, taps, self.c_pitch), dtype=np.uint8)
                img[:, :, :p["c"]] = packed.transpose(2, 0, 1)
                img = img.reshape(cols, self.b_stride)
        else:
            taps = p["kh"] * p["kw"]
            packed = self._packed(self.wt.reshape(taps, p["c"]), True)
            self.b_stride = _round_up(packed.shape[1], 8)
            img = np.zeros((taps, self.b_stride), dtype=np.uint8)
            img[:, :packed.shape[1]] = packed
        self._load(builder, img, salloc, "b")

    # ------------------------------------------------------------ descriptors
    def descriptors(self, job, chans=(0, 1, 2), out_chan=3, sems=None, max_len=255):
        """DMA-in of A, B and P, the ARRAY command, DMA-out of C.

        Without ``sems`` the ARRAY command and the DMA-out carry the FENCE
        flag. With ``sems`` = (s_in, s_out) every load signals s_in, the ARRAY
        command is preceded by NOPs that each wait for one load, and the
        DMA-out waits on s_out, which the ARRAY command signals. The NOPs do
        not hold the ARRAY command (CTRL and ARRAY issue independently), so
        it may start before the loads complete: a caller that needs the
        order takes the loads and the DMA-out of this list and builds NOPs
        of its own, the last signalling a semaphore that the ARRAY command
        waits on (test_semaphores, test_lockstep_traffic).
        """
        descs = []
        for i, ld in enumerate(self.loads):
            hdr = {} if sems is None else {"signal": sems[0]}
            descs.append(nh_desc.dma(
                job, chans[i % len(chans)], "rd", ld["mem"], ld["spad"], ld["row_bytes"],
                rows=ld["rows"], planes=ld.get("planes", 1), mem_rs=ld["mem_rs"],
                mem_ps=ld.get("mem_ps", 0), spad_rs=ld["spad_rs"], spad_ps=ld.get("spad_ps", 0),
                pad=ld.get("pad", (0, 0, 0, 0)), pad_byte=ld.get("pad_byte", 0),
                max_len=max_len, **hdr))  # yapf: disable
        if sems is not None:
            for _ in self.loads:
                descs.append(nh_desc.nop(job, wait=sems[0]))
            op_hdr = {"signal": sems[1]}
            out_hdr = {"wait": sems[1]}
        else:
            op_hdr = {"fence": True}
            out_hdr = {"fence": True}
        descs.append(self.array_descriptor(job, **op_hdr))
        descs.append(nh_desc.dma(
            job, out_chan, "wr", self.c_mem, self.c_spad, self.out_width(), rows=self.m_rows,
            mem_rs=self.out_width(), spad_rs=self.c_stride, max_len=max_len,
            **out_hdr))  # yapf: disable
        return descs

    def array_descriptor(self, job, **hdr):
        p = self.p
        common = dict(
            a_signed=p["a_signed"], b_signed=p["b_signed"], b_kmajor=p["b_kmajor"],
            out_fmt=p["out_fmt"], out_signed=p["out_signed"], bias=p["bias"], clip=p["clip"],
            a_zp=p["a_zp"], out_zp=p["out_zp"], in_fmt=p.get("in_fmt", "int8"),
        )  # yapf: disable
        common.update(hdr)
        if self.kind == "matmul":
            return nh_desc.matmul(job, self.a_spad, self.b_spad, self.c_spad, self.p_spad,
                                  p["m"], p["n"], p["k"], self.a_stride, self.b_stride,
                                  self.c_stride, a_kmajor=p["a_kmajor"], **common)
        conv = dict(
            batch=p["batch"], oh=self.oh, ow=self.ow, kh=p["kh"], kw=p["kw"],
            a_stride=self.a_stride, b_stride=self.b_stride, c_stride=self.c_stride,
            img_stride=self.img_stride, c_pitch=self.c_pitch, sh=p["sh"], sw=p["sw"],
            dh=p["dh"], dw=p["dw"],
        )  # yapf: disable
        conv.update(common)
        if self.kind == "conv":
            return nh_desc.conv(job, self.a_spad, self.b_spad, self.c_spad, self.p_spad,
                                n=p["n"], cin=p["c"], **conv)
        conv.pop("b_kmajor")
        return nh_desc.dwconv(job, self.a_spad, self.b_spad, self.c_spad, self.p_spad,
                              ch=p["c"], **conv)

    # ------------------------------------------------------------ references
    def onnx_int32(self):
        """INT32 results [M][N] from onnxruntime, plus bias modulo 2^32 when
        BIAS_EN (the post-processing of an INT32 output)."""
        p = self.p
        if self.kind == "matmul":
            acc = nh_onnx_ref.matmul_integer(self.a, self.b, p["a_zp"], self.b_zp)
        elif self.kind == "conv":
            acc = nh_onnx_ref.conv_integer(self.xp, self.wt, p["a_zp"], self.b_zp,
                                           (p["sh"], p["sw"]), (p["dh"], p["dw"]))
        else:
            acc = nh_onnx_ref.dwconv_integer(self.xp, self.wt, p["a_zp"], self.b_zp,
                                             (p["sh"], p["sw"]), (p["dh"], p["dw"]))
        acc = np.asarray(acc, dtype=np.int64).reshape(self.m_rows, p["n"])
        if p["bias"]:
            acc = acc + self.bias_v[None, :]
        return ((acc + (1 << 31)) % (1 << 32) - (1 << 31)).astype(np.int32)

    def onnx_int8(self):
        """INT8 results [M][N] (as stored bytes) from the onnxruntime
        accumulators and the requantization formula of the specification
        (exact product, round half up by the shift, output zero point,
        saturation, clip), in Python integers."""
        p = self.p
        v = self.onnx_int32().astype(np.int64)
        lo, hi = (-128, 127) if p["out_signed"] else (0, 255)
        out = np.zeros(v.shape, dtype=np.uint8)
        for n in range(p["n"]):
            s = 31 + int(self.shift[n])
            mult = int(self.mult[n])
            for m in range(v.shape[0]):
                q = (int(v[m, n]) * mult + (1 << (s - 1))) >> s
                r = min(max(q + p["out_zp"], lo), hi)
                if p["clip"] is not None:
                    r = min(max(r, p["clip"][0]), p["clip"][1])
                out[m, n] = r & 0xFF
        return out

    def dut_int8(self, mem_bytes):
        """The INT8 result as read back from memory."""
        return np.frombuffer(bytes(mem_bytes), dtype=np.uint8).reshape(self.m_rows, self.p["n"])

    def dut_int32(self, mem_bytes):
        """The INT32 result as read back from memory (little endian)."""
        return np.frombuffer(bytes(mem_bytes), dtype="<i4").reshape(self.m_rows, self.p["n"])

    def describe(self):
        keys = sorted(self.p)
        return f"{self.kind} " + " ".join(f"{k}={self.p[k]}" for k in keys)
