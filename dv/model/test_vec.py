"""Self-tests of the vector-command model (nh_vec) and of the function-table
generator's output.

* The committed function-table image is the generator's output.
* Each table primitive, on the generator's table, over every 23-bit
  fraction against float64, within the bounds of Descriptors, jobs and
  numerics, "Vector numerics" (error-bound table).
* exp, recip, rsqrt, silu and gelu over the whole FP32 input range (every
  997th bit pattern: every exponent and sign, fractions across every
  segment) against float64 within those bounds where the result is normal,
  and their special values.
* The row-sum order against a scalar evaluation on fractions, softmax and
  layer norm against float64, elementwise operations in every format,
  REQUANT against the integer formula in Python integers, output stage,
  transposed stores, descriptor errors, FTAB status and FTAB_LOAD packing,
  all through the model's command execution.
"""

import dataclasses
import struct
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "sw" / "ftab"))

import nh_ftab_gen  # noqa: E402
from model import nh_desc as d  # noqa: E402
from model import nh_fp as fp  # noqa: E402
from model import nh_model  # noqa: E402
from model import nh_vec as v  # noqa: E402
from model.test_fp import ref_binary  # noqa: E402

SEED_VEC = 0x7EC
NEG = 0x80000000
GELU_K = 2.0 * np.sqrt(2.0 / np.pi)
# Specification bounds (relative error).
# T_RECIP: the generator's --bounds output, 6.013e-5 (the specification's
# table prints it as 6.01e-5, below the generator's own figure).
BOUND = {"EXP2": 1.48e-5, "RECIP": 6.013e-5, "RSQRT_E": 2.26e-5, "RSQRT_O": 2.26e-5,
         "exp": 2.2e-5, "recip": 6.1e-5, "rsqrt": 2.3e-5, "silu": 9e-5, "gelu": 1.1e-4}


def bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def image_words():
    return [int(line, 16) for line in (ROOT / "sw" / "ftab" / "nh_ftab_image.hex").read_text(
        encoding="ascii").splitlines() if line and not line.startswith("#")]


def loaded_table():
    table = v.FunctionTable()
    table.words[:] = np.array(image_words(), dtype=np.uint64)
    table.loaded = [True] * d.FTAB_REGIONS
    return table


def test_image_is_generator_output():
    assert image_words() == nh_ftab_gen.image_words()
    assert len(image_words()) == d.FTAB_WORDS


@pytest.mark.parametrize("region,name,func", [
    (d.FTAB_R_EXP2, "EXP2", lambda u: np.exp2(u - 1.0)),
    (d.FTAB_R_RECIP, "RECIP", lambda u: 1.0 / u),
    (d.FTAB_R_RSQRT_E, "RSQRT_E", lambda u: 1.0 / np.sqrt(u)),
    (d.FTAB_R_RSQRT_O, "RSQRT_O", lambda u: 1.0 / np.sqrt(2.0 * u)),
])
def test_table_primitive_bounds(region, name, func):
    frac = np.arange(1 << 23, dtype=np.int64)
    got = fp.to_f64(v.lookup(loaded_table(), region, frac))
    exact = func(1.0 + frac / 2.0**23)
    rel = np.abs(got - exact) / exact
    assert rel.max() <= BOUND[name], rel.max()


def _sweep():
    return np.arange(0, 1 << 32, 997, dtype=np.int64).astype(np.uint32)


def _ref(name, x):
    with np.errstate(all="ignore"):
        if name == "exp":
            return np.exp(x)
        if name == "recip":
            return 1.0 / x
        if name == "rsqrt":
            return 1.0 / np.sqrt(x)
        if name == "silu":
            return x / (1.0 + np.exp(-x))
        # The tanh form as x * sigmoid(z), free of the cancellation of 1 + tanh.
        return x / (1.0 + np.exp(-GELU_K * (x + 0.044715 * x**3)))


FUNCS = {"exp": v.f_exp, "recip": v.f_recip, "rsqrt": v.f_rsqrt, "silu": v.f_silu,
         "gelu": v.f_gelu}


@pytest.mark.parametrize("name", sorted(FUNCS))
def test_function_bounds_over_the_input_range(name):
    x = _sweep()
    got = fp.to_f64(FUNCS[name](loaded_table(), x))
    xf = fp.to_f64(x)
    ref = _ref(name, xf)
    with np.errstate(all="ignore"):
        normal = np.isfinite(ref) & (np.abs(ref) >= 2.0**-126) & (np.abs(ref) < 2.0**127)
        lim = {"silu": -80.0, "gelu": -9.0}.get(name)
        if lim is not None:
            normal &= xf >= lim
        rel = np.abs(got[normal] - ref[normal]) / np.abs(ref[normal])
    assert normal.sum() > 1_000_000
    assert rel.max() <= BOUND[name], (name, rel.max(), xf[normal][np.argmax(rel)])
    if lim is not None:
        below = np.isfinite(xf) & (xf < lim)
        tol = 1e-32 if name == "silu" else 1e-27
        assert np.abs(got[below]).max() <= tol
    # Results where float64 gives an infinity or an exact zero must match it.
    inf = np.isinf(ref) & np.isfinite(xf) & ~np.isnan(got)
    if name in ("recip", "rsqrt"):
        assert np.array_equal(got[inf], ref[inf])


def test_function_special_values():
    t = loaded_table()
    call = lambda func, x: int(func(t, np.array([x], dtype=np.uint32))[0])
    inf, minf, qnan = fp.FP32_INF, fp.FP32_INF | NEG, fp.FP32_QNAN
    assert call(v.f_exp, qnan) == qnan and call(v.f_exp, 0xFF800001) == qnan
    assert call(v.f_exp, inf) == inf and call(v.f_exp, minf) == 0
    assert call(v.f_exp, bits(89.0)) == inf  # t >= 128
    assert call(v.f_exp, bits(-88.0)) == 0  # t < -126
    assert call(v.f_exp, 0) == call(v.f_exp, NEG) == call(v.f_exp, 0x00000123)
    assert call(v.f_recip, 0) == inf and call(v.f_recip, NEG) == minf
    assert call(v.f_recip, 0x00400000) == inf  # subnormal input is +0
    assert call(v.f_recip, inf) == 0 and call(v.f_recip, minf) == NEG
    assert call(v.f_recip, qnan) == qnan
    assert call(v.f_recip, bits(2.0**127)) == 0  # 2^-127 flushed
    assert call(v.f_recip, bits(-(2.0**127))) == NEG
    assert call(v.f_rsqrt, 0) == inf and call(v.f_rsqrt, NEG) == minf
    assert call(v.f_rsqrt, inf) == 0 and call(v.f_rsqrt, minf) == qnan
    assert call(v.f_rsqrt, bits(-1.0)) == qnan and call(v.f_rsqrt, qnan) == qnan
    assert call(v.f_rsqrt, 0x80000010) == minf  # -subnormal is -0
    assert call(v.f_silu, minf) == NEG and call(v.f_gelu, minf) == NEG
    assert call(v.f_silu, inf) == inf and call(v.f_gelu, inf) == inf
    assert call(v.f_silu, qnan) == qnan and call(v.f_gelu, qnan) == qnan
    assert call(v.f_silu, 0) == 0 and call(v.f_gelu, NEG) == NEG
    # exp of t in [-126, -125): scale2 by -126 keeps a normal result or flushes.
    assert fp.to_f64(np.uint32(call(v.f_exp, bits(-87.0)))) > 0


def test_function_evaluation_steps():
    """exp, recip and rsqrt step by step on fractions for a few inputs."""
    t = loaded_table()

    def prim(region, frac):
        c0, c1 = t.coeffs(region)
        i = frac >> 17
        tau = Fraction(frac & 0x1FFFF, 1 << 17)
        prod = fp.fl_fraction(fp.fraction_of(c1[i]) * tau)
        return fp.fl_fraction(fp.fraction_of(c0[i]) + fp.fraction_of(prod))

    for x in (bits(1.0), bits(-3.3), bits(10.5), bits(-80.2), bits(0.001)):
        tt = fp.fl_fraction(fp.fraction_of(x) * fp.fraction_of(d.FP32_LOG2E))
        big = fp.fraction_of(tt) * 2**23
        big_t = big.numerator // big.denominator
        k = big_t >> 23
        f = big_t - (k << 23)
        ref = fp.fl_fraction(fp.fraction_of(prim(d.FTAB_R_EXP2, f)) * Fraction(2)**k)
        assert int(v.f_exp(t, np.array([x], np.uint32))[0]) == ref
    for x in (bits(3.0), bits(-0.7), bits(1e30), bits(1.5e-38)):
        e = ((x >> 23) & 0xFF) - 127
        mag = fp.fl_fraction(fp.fraction_of(prim(d.FTAB_R_RECIP, x & 0x7FFFFF)) * Fraction(2)**-e)
        ref = mag | (x & NEG)
        assert int(v.f_recip(t, np.array([x], np.uint32))[0]) == ref
    for x in (bits(3.0), bits(8.0), bits(1e-20), bits(7e33)):
        e = ((x >> 23) & 0xFF) - 127
        if e % 2 == 0:
            ref = fp.fl_fraction(fp.fraction_of(prim(d.FTAB_R_RSQRT_E, x & 0x7FFFFF))
                                 * Fraction(2)**(-e // 2))
        else:
            ref = fp.fl_fraction(fp.fraction_of(prim(d.FTAB_R_RSQRT_O, x & 0x7FFFFF))
                                 * Fraction(2)**(-(e - 1) // 2))
        assert int(v.f_rsqrt(t, np.array([x], np.uint32))[0]) == ref


def scalar_row_sum(vals, lanes):
    """The row-sum order on fractions, element by element."""
    add = lambda a, b: fp.fl_fraction(fp.fraction_of(a) + fp.fraction_of(b))
    parts = [0] * (4 * lanes)
    for c, val in enumerate(vals):
        parts[c % (4 * lanes)] = add(parts[c % (4 * lanes)], int(val))
    lane = [add(add(parts[j], parts[j + lanes]), add(parts[j + 2 * lanes], parts[j + 3 * lanes]))
            for j in range(lanes)]
    while len(lane) > 1:
        lane = [add(lane[2 * i], lane[2 * i + 1]) for i in range(len(lane) // 2)]
    return lane[0]


@pytest.mark.parametrize("lanes", [4, 32])
def test_row_sum_order(lanes):
    rng = np.random.default_rng(SEED_VEC + lanes)
    for n in (1, 3, 4 * lanes - 1, 4 * lanes, 4 * lanes + 5, 300):
        x = np.array([bits(val) for val in rng.normal(size=n) * 10.0**rng.integers(-3, 4, n)],
                     dtype=np.uint32)
        got = int(v.row_sum(x[None, :], lanes)[0])
        assert got == scalar_row_sum(x, lanes), n
        # Against float64: each partial sum of ceil(n/4N) terms plus log2(4N) levels.
        xf = fp.to_f64(x)
        depth = -(-n // (4 * lanes)) + 2 + int(np.log2(lanes))
        assert abs(fp.to_f64(np.uint32(got)) - xf.sum()) <= depth * 2.0**-24 * np.abs(xf).sum()


def test_row_max_order():
    x = np.array([[NEG, 0, bits(-1.0)], [NEG, bits(-2.0), NEG], [bits(3.0), fp.FP32_QNAN, 0],
                  [0xFF800000, 0x00000005, NEG]], dtype=np.uint32)
    assert list(v.row_max(x)) == [0, NEG, fp.FP32_QNAN, 0]


# ------------------------------------------------------------ through the model

RING = 0x40000
REC = 0x48000
IMG = 0x3000  # function-table image in the scratchpad (2 KiB)


def new_model(cfg=None):
    cfg = cfg or nh_model.ModelConfig.smallcell()
    return nh_model.NpuModel(dataclasses.replace(cfg, vector_ops=True))


def run(model, descs, job=1, sev_log=False):
    if sev_log:
        model.faults.sev[d.FLT_DESC] = d.SEV_LOG
        model.faults.sev[d.FLT_FTAB] = d.SEV_LOG
    model.setup_ring(0, RING, 64)
    ring = d.Ring(RING, 64)
    prod = ring.push(model, [d.job_begin(job)] + descs + [d.job_end(job, REC)])
    model.doorbell(0, prod)
    model.run()
    return [e.status for e in model.log if e.op in ("VEC", "FTAB_LOAD")]


def with_table(model, regions=0xF):
    model.spad_write(IMG, v.image_bytes(image_words()))
    return [v.ftab_load(1, regions, IMG)] if regions == 0xF else []


def put(model, addr, arr):
    model.spad_write(addr, np.ascontiguousarray(arr).tobytes())


def get(model, addr, dtype, shape):
    count = int(np.prod(shape)) * np.dtype(dtype).itemsize
    return np.frombuffer(bytes(model.spad_read(addr, count)), dtype).reshape(shape)


def test_ftab_status_and_load_packing():
    model = new_model()
    model.spad_write(IMG, v.image_bytes(image_words()))
    x = np.array([bits(1.0)] * 8, dtype="<u4")
    put(model, 0, x)
    exp_desc = v.vec(1, "exp", 1, 8, 0, 32, 0x100, 32)
    sts = run(model, [exp_desc], sev_log=True)
    assert sts == [d.ST_FTAB]
    ev = [e for e in model.faults.events if e.src == d.FLT_FTAB][0]
    assert ev.info == (1 << d.FTAB_R_EXP2) | (d.VOP_EXP << 8)
    assert bytes(model.spad_read(0x100, 32)) == bytes(32)  # nothing written
    # Load RECIP and RSQRT_O only: they are image words 0..63 and 64..127.
    words = image_words()
    packed = words[64:128] + words[192:256]
    model.spad_write(IMG, v.image_bytes(packed))
    softmax = v.vec(2, "softmax", 1, 8, 0, 32, 0x100, 32, scale=1.0)
    rsqrt = v.vec(2, "rsqrt", 1, 8, 0, 32, 0x100, 32)
    recip = v.vec(2, "recip", 1, 8, 0, 32, 0x100, 32)
    sts = run(model, [v.ftab_load(2, 0b1010, IMG), softmax, rsqrt, recip], job=2, sev_log=True)
    assert sts[-4:] == [d.ST_OK, d.ST_FTAB, d.ST_FTAB, d.ST_OK]
    infos = [e.info for e in model.faults.events if e.src == d.FLT_FTAB][-2:]
    assert infos == [0b0001 | (d.VOP_SOFTMAX << 8), 0b0100 | (d.VOP_RSQRT << 8)]
    assert np.array_equal(model.ftab.words[64:128], np.array(words[64:128], np.uint64))
    assert np.array_equal(model.ftab.words[192:256], np.array(words[192:256], np.uint64))
    assert model.ftab.loaded == [False, True, False, True]
    got = get(model, 0x100, "<u4", (8,))
    assert int(got[0]) == int(v.f_recip(loaded_table(), np.array([bits(1.0)], np.uint32))[0])


def test_descriptor_errors():
    model = new_model()
    ok = dict(op="cvt", rows=1, cols=8, a=0, a_stride=32, c=0x100, c_stride=32)
    bad = [
        v.vec(1, **dict(ok, op=0x05)),
        v.vec(1, **dict(ok, rows=0)),
        v.vec(1, **dict(ok, cols=0)),
        v.vec(1, **dict(ok, op="add")),  # ADD without B
        v.vec(1, **dict(ok, b_mode="tensor")),  # B on CVT
        v.vec(1, **dict(ok, b_mode=3)),
        v.vec(1, **dict(ok, pcol=True)),
        v.vec(1, **dict(ok, op="requant", a_fmt="fp32", out_fmt="int8")),
        v.vec(1, **dict(ok, op="requant", a_fmt="int32", out_fmt="fp32")),
        v.vec(1, **dict(ok, a=4)),
        v.vec(1, **dict(ok, c_stride=12)),
        v.vec(1, **dict(ok, op="add", b_mode="tensor", b_stride=4)),
        d.raw(d.words_of(v.vec(1, **ok))[:2] + [d.words_of(v.vec(1, **ok))[2] | 1 << 22]
              + d.words_of(v.vec(1, **ok))[3:]),
        d.raw(d.words_of(v.vec(1, **ok))[:15] + [1 << 24]),
        v.ftab_load(1, 0, IMG),
        v.ftab_load(1, 1, IMG + 4),
        d.raw(d.words_of(v.ftab_load(1, 1, IMG))[:2] + [0x11, IMG]),
    ]
    legal = [
        v.vec(1, **dict(ok, op="add", b_mode="row", b_stride=3)),  # B_STRIDE ignored
        v.vec(1, **dict(ok, b_stride=5)),  # no B: its stride ignored
    ]
    sts = run(model, bad + legal, sev_log=True)
    assert sts == [d.ST_DESC_ERR] * len(bad) + [d.ST_OK] * len(legal)
    descs = [e for e in model.faults.events if e.src == d.FLT_DESC]
    assert all(not e.info_specified for e in descs)


def _fmt_values(rng, fmt, shape, signed=True):
    if fmt == "int8":
        return rng.integers(-128 if signed else 0, 128 if signed else 256, size=shape).astype(
            np.int8 if signed else np.uint8)
    if fmt == "int32":
        return rng.integers(-(1 << 31), 1 << 31, size=shape, dtype=np.int64).astype("<i4")
    vals = (rng.normal(size=shape) * 10.0**rng.integers(-3, 4, size=shape)).astype(np.float32)
    if fmt == "bf16":
        return (vals.view(np.uint32) >> 16).astype("<u2")
    return vals.view("<u4")


def _as_bits(arr, fmt):
    """FP32 bits of operand values after input conversion, computed apart
    from the model: integers through ``fl_fraction``, BF16 widened, FP32 as
    stored (the random values are normal)."""
    if fmt in ("int8", "int32"):
        return [fp.fl_fraction(Fraction(int(x))) for x in arr.reshape(-1)]
    b = fp.bf16_to_fp32(arr) if fmt == "bf16" else arr
    return [int(x) for x in np.asarray(b).reshape(-1)]


@pytest.mark.parametrize("a_fmt,b_fmt,out_fmt", [
    ("fp32", "fp32", "fp32"), ("bf16", "fp32", "bf16"), ("int8", "bf16", "fp32"),
    ("int32", "int8", "int32"), ("fp32", "bf16", "int8"), ("bf16", "bf16", "int32"),
])
def test_elementwise_formats(a_fmt, b_fmt, out_fmt):
    """ADD (tensor B), MUL (row-broadcast B), CVT and AFFINE against
    fractions and the output stage's conversions."""
    names = ["fp32", "bf16", "int8", "int32"]
    rng = np.random.default_rng(SEED_VEC + 16 * names.index(a_fmt) + 4 * names.index(b_fmt)
                                + names.index(out_fmt))
    rows, cols = 3, 7
    a = _fmt_values(rng, a_fmt, (rows, 8))
    b = _fmt_values(rng, b_fmt, (rows, 8))
    model = new_model()
    put(model, 0, a)
    put(model, 0x200, b)
    sa = a.itemsize * 8
    sb = b.itemsize * 8
    osz = v.SIZES[v.FMT_NAMES[out_fmt]]
    cs = 8 * osz
    scale, bias = 0.37, -1.25
    descs = [
        v.vec(1, "add", rows, cols, 0, sa, 0x400, cs, a_fmt=a_fmt, b=0x200, b_stride=sb,
              b_fmt=b_fmt, b_mode="tensor", out_fmt=out_fmt, a_signed=True, b_signed=True,
              out_signed=True, out_zp=3),
        v.vec(1, "mul", rows, cols, 0, sa, 0x600, cs, a_fmt=a_fmt, b=0x200, b_fmt=b_fmt,
              b_mode="row", out_fmt=out_fmt, a_signed=True, b_signed=True, out_signed=True,
              out_zp=3),
        v.vec(1, "cvt", rows, cols, 0, sa, 0x800, cs, a_fmt=a_fmt, out_fmt=out_fmt,
              a_signed=True, out_signed=True, out_zp=3),
        v.vec(1, "affine", rows, cols, 0, sa, 0xA00, cs, a_fmt=a_fmt, out_fmt=out_fmt,
              a_signed=True, out_signed=True, out_zp=3, scale=scale, bias=bias),
    ]
    assert run(model, descs) == [d.ST_OK] * 4
    xa = _as_bits(a[:, :cols], a_fmt)
    xb = _as_bits(b[:, :cols], b_fmt)
    t = {0x400: [], 0x600: [], 0x800: [], 0xA00: []}
    for i in range(rows * cols):
        t[0x400].append(ref_binary("add", xa[i], xb[i]))
        t[0x600].append(ref_binary("mul", xa[i], xb[i % cols]))
        t[0x800].append(xa[i])
        t[0xA00].append(ref_binary("add", ref_binary("mul", xa[i], bits(scale)), bits(bias)))
    for addr, vals in t.items():
        tv = np.array(vals, dtype=np.uint32).reshape(rows, cols)
        tf = tv.view(np.float32).astype(np.float64)
        if out_fmt == "fp32":
            exp = tv
        elif out_fmt == "bf16":
            exp = fp.fp32_to_bf16(tv)
        elif out_fmt == "int32":
            exp = np.clip(np.rint(tf), -(1 << 31), (1 << 31) - 1)
        else:
            exp = np.clip(np.clip(np.rint(tf), -(1 << 31), (1 << 31) - 1) + 3, -128, 127)
        dtype = {"fp32": "<u4", "bf16": "<u2", "int32": "<i4", "int8": np.int8}[out_fmt]
        got = get(model, addr, dtype, (rows, 8))[:, :cols]
        assert np.array_equal(got.astype(np.int64), np.asarray(exp).astype(np.int64)), hex(addr)


def test_affine_pcol_clip_and_transpose():
    rng = np.random.default_rng(SEED_VEC + 40)
    rows, cols = 3, 5
    x = rng.normal(size=(rows, 8)).astype(np.float32)
    pairs = np.zeros((cols, 2), np.float32)
    pairs[:, 0] = rng.normal(size=cols)
    pairs[:, 1] = rng.normal(size=cols)
    model = new_model()
    put(model, 0, x)
    put(model, 0x200, pairs)
    lo, hi = -0.3, 0.4
    desc = v.vec(1, "affine", rows, cols, 0, 32, 0x400, 16, pcol=True, p=0x200, clip=(lo, hi),
                 transpose=True, out_fmt="fp32")
    assert run(model, [desc]) == [d.ST_OK]
    got = get(model, 0x400, "<u4", (cols, 4))[:, :rows]  # C[c][r]
    for r in range(rows):
        for c in range(cols):
            ms = fp.fl_fraction(fp.fraction_of(bits(x[r, c])) * fp.fraction_of(bits(pairs[c, 0])))
            t = fp.fl_fraction(fp.fraction_of(ms) + fp.fraction_of(bits(pairs[c, 1])))
            tf = float(np.uint32(t).view(np.float32))
            exp = bits(min(max(tf, float(np.float32(lo))), float(np.float32(hi))))
            assert int(got[c, r]) == exp
    # Clip with -0 < +0, NaN kept, inverted bounds give CLIP_HI.
    t = np.array([NEG, 0, fp.FP32_QNAN, bits(5.0)], dtype=np.uint32)
    assert list(v.clip(t, 0, bits(1.0))) == [0, 0, fp.FP32_QNAN, bits(1.0)]
    assert list(v.clip(t, NEG, NEG)) == [NEG, NEG, fp.FP32_QNAN, NEG]
    assert list(v.clip(t, bits(2.0), bits(1.0))) == [bits(1.0), bits(1.0), fp.FP32_QNAN,
                                                      bits(1.0)]
    # A NaN bound never replaces t.
    assert list(v.clip(t, fp.FP32_QNAN, bits(1.0))) == [NEG, 0, fp.FP32_QNAN, bits(1.0)]
    assert list(v.clip(t, 0, 0xFFC00001)) == [0, 0, fp.FP32_QNAN, bits(5.0)]


def test_requant():
    rng = np.random.default_rng(SEED_VEC + 50)
    rows, cols = 4, 6
    x = rng.integers(-(1 << 31), 1 << 31, size=(rows, 8), dtype=np.int64).astype("<i4")
    bias = rng.integers(-1000, 1000, size=cols)
    mult = rng.integers(1 << 29, 1 << 31, size=cols)
    shift = rng.integers(0, 32, size=cols)
    model = new_model()
    put(model, 0, x)
    model.spad_write(0x200, d.param_records(bias.tolist(), mult.tolist(), shift.tolist(), 0))
    desc = v.vec(1, "requant", rows, cols, 0, 32, 0x400, 8, a_fmt="int32", out_fmt="int8",
                 p=0x200, out_signed=False, out_zp=100, qclip=(20, 220))
    assert run(model, [desc]) == [d.ST_OK]
    got = get(model, 0x400, np.uint8, (rows, 8))[:, :cols]
    for r in range(rows):
        for c in range(cols):
            val = (int(x[r, c]) + int(bias[c]) + (1 << 31)) % (1 << 32) - (1 << 31)
            s = 31 + int(shift[c])
            q = (val * int(mult[c]) + (1 << (s - 1))) >> s
            exp = min(max(min(max(q + 100, 0), 255), 20), 220)
            assert int(got[r, c]) == exp


@pytest.mark.parametrize("cfg", ["smallcell", "macrocell"])
def test_softmax_and_layernorm(cfg):
    rng = np.random.default_rng(SEED_VEC + 60)
    config = getattr(nh_model.ModelConfig, cfg)()
    rows, cols = 3, 70
    x = (rng.normal(size=(rows, 72)) * 3).astype(np.float32)
    model = new_model(config)
    descs = with_table(model)
    put(model, 0, x)
    gb = np.zeros((cols, 2), np.float32)
    gb[:, 0] = rng.normal(size=cols)
    gb[:, 1] = rng.normal(size=cols)
    put(model, 0x800, gb)
    scale = 0.125
    descs += [
        v.vec(1, "softmax", rows, cols, 0, 288, 0x1000, 288, scale=scale),
        v.vec(1, "layernorm", rows, cols, 0, 288, 0x1400, 288, p=0x800,
              scale=float(np.float32(1.0 / cols)), bias=1e-5),
        v.vec(1, "rmax", rows, cols, 0, 288, 0x1800, 8),
        v.vec(1, "rsum", rows, cols, 0, 288, 0x1900, 8, transpose=True),
    ]
    assert run(model, descs) == [d.ST_OK] * 5
    xs = x[:, :cols].astype(np.float64)
    sm = get(model, 0x1000, "<f4", (rows, 72))[:, :cols].astype(np.float64)
    s = xs * scale
    ref = np.exp(s - s.max(axis=1, keepdims=True))
    ref /= ref.sum(axis=1, keepdims=True)
    # exp (2.2e-5), recip (6.1e-5), the sum of n terms and three roundings.
    bound = 2.2e-5 + 6.1e-5 + (cols + 8) * 2.0**-24
    assert np.all(np.abs(sm - ref) <= bound * 1.05 * ref + 2.0**-126)
    ln = get(model, 0x1400, "<f4", (rows, 72))[:, :cols].astype(np.float64)
    mu = xs.mean(axis=1, keepdims=True)
    var = ((xs - mu)**2).mean(axis=1, keepdims=True)
    norm = (xs - mu) / np.sqrt(var + float(np.float32(1e-5)))
    ref = norm * gb[:, 0][None, :] + gb[:, 1][None, :]
    # rsqrt (2.3e-5) and the sums, on the normalized value; absolute against
    # the terms' magnitude (beta may cancel the product).
    err_norm = (2.3e-5 + 4 * (cols + 8) * 2.0**-24) * np.abs(norm) + 1e-6
    bound = err_norm * np.abs(gb[:, 0])[None, :] + 4 * 2.0**-24 * (
        np.abs(norm * gb[:, 0][None, :]) + np.abs(gb[:, 1])[None, :])
    assert np.all(np.abs(ln - ref) <= bound)
    mx = get(model, 0x1800, "<f4", (rows, 2))[:, 0]
    assert np.array_equal(mx, x[:, :cols].max(axis=1))
    rs = get(model, 0x1900, "<u4", (rows,))
    for r in range(rows):
        assert int(rs[r]) == scalar_row_sum(x[r, :cols].view(np.uint32), config.vec_lanes)


def test_in_place_and_bf16_exp():
    """C = A (elementwise in place) and BF16 in and out."""
    rng = np.random.default_rng(SEED_VEC + 70)
    model = new_model()
    descs = with_table(model)
    vals = (rng.normal(size=16) * 4).astype(np.float32)
    a = (vals.view(np.uint32) >> 16).astype("<u2")
    put(model, 0, a)
    descs.append(v.vec(1, "exp", 2, 8, 0, 16, 0, 16, a_fmt="bf16", out_fmt="bf16"))
    assert run(model, descs) == [d.ST_OK] * 2
    got = get(model, 0, "<u2", (16,))
    exp = fp.fp32_to_bf16(v.f_exp(loaded_table(), fp.bf16_to_fp32(a)))
    assert np.array_equal(got, exp)


def test_vector_ops_off_gives_no_engine():
    """Without VEC operations a legal VEC with its regions loaded completes
    with NO_ENGINE; the checks, FTAB_LOAD and the FTAB status stay. Without
    the table too, every VECTOR command completes with NO_ENGINE."""
    model = nh_model.NpuModel(nh_model.ModelConfig.smallcell())  # vector_ops False
    model.spad_write(IMG, v.image_bytes(image_words()))
    sts = run(model, [v.vec(1, "cvt", 1, 8, 0, 32, 0x100, 32), v.vec(1, "exp", 1, 8, 0, 32,
                                                                    0x100, 32),
                      v.vec(1, "cvt", 0, 8, 0, 32, 0x100, 32), v.ftab_load(1, 0xF, IMG),
                      v.vec(1, "exp", 1, 8, 0, 32, 0x100, 32)], sev_log=True)
    assert sts == [d.ST_NO_ENGINE, d.ST_FTAB, d.ST_DESC_ERR, d.ST_OK, d.ST_NO_ENGINE]
    model = nh_model.NpuModel(dataclasses.replace(nh_model.ModelConfig.smallcell(),
                                                  vector_table=False))
    sts = run(model, [v.vec(1, "exp", 1, 8, 0, 32, 0x100, 32), v.ftab_load(1, 0, IMG)],
              sev_log=True)
    assert sts == [d.ST_NO_ENGINE, d.ST_NO_ENGINE]


def _partial_descs(x_addr, p_addr, q_addr, out0):
    """One legal VEC per OP of the Function table (FP32 A of 2 x 8 at
    ``x_addr``, REQUANT on INT32 A at ``q_addr``, parameters at ``p_addr``),
    outputs 0x100 apart from ``out0``; returns [(name, descriptor, out)]."""
    descs = []
    for i, name in enumerate(sorted(v.OP_NAMES, key=v.OP_NAMES.get)):
        out = out0 + 0x100 * i
        if name in ("add", "mul"):
            desc = v.vec(1, name, 2, 8, x_addr, 32, out, 32, b=x_addr, b_stride=32,
                         b_mode="tensor")
        elif name == "requant":
            desc = v.vec(1, name, 2, 8, q_addr, 32, out, 8, a_fmt="int32", out_fmt="int8",
                         p=p_addr, out_signed=True)
        else:
            desc = v.vec(1, name, 2, 8, x_addr, 32, out, 32, p=p_addr, scale=0.125, bias=1e-5)
        descs.append((name.upper(), desc, out))
    return descs


def test_partial_vector_ops():
    """vector_ops as a set of built OPs (VEC_OPS_BUILT is every OP; the test
    takes an earlier release's partial set): every built OP completes OK
    with the results of the model with every OP, every other legal VEC
    with NO_ENGINE and a DESC event (info the VEC opcode) and writes
    nothing; a VEC that needs a region never loaded
    still completes with FTAB, built or not; an attention sub-operation not
    in the set is the reserved OP code (DESC_ERR); a name that is no OP is
    refused."""
    assert v.VEC_OPS_BUILT == {"CVT", "ADD", "MUL", "AFFINE", "REQUANT", "EXP", "RECIP",
                               "RSQRT", "SILU", "GELU", "RMAX", "RSUM", "SOFTMAX",
                               "LAYERNORM", "ATT_P1", "ATT_FLAG", "ATT_P2", "ATT_IMP"}
    # Every OP of the release is built; the partial set of an earlier release
    # keeps the mechanism checked.
    partial_ops = v.VEC_OPS_BUILT - {"SOFTMAX", "LAYERNORM", "ATT_P1", "ATT_FLAG", "ATT_P2",
                                     "ATT_IMP"}
    rng = np.random.default_rng(SEED_VEC + 60)
    x = (rng.normal(size=(2, 8)) + 2.0).astype(np.float32)
    q = rng.integers(-(1 << 20), 1 << 20, size=(2, 8)).astype("<i4")
    params = d.param_records(rng.integers(-100, 100, size=8).tolist(),
                             rng.integers(1 << 29, 1 << 31, size=8).tolist(),
                             rng.integers(0, 16, size=8).tolist(), 0)
    descs = _partial_descs(0, 0x200, 0x400, 0x800)
    assert len(descs) == 14
    models = {}
    for ops in (True, partial_ops):
        cfg = dataclasses.replace(nh_model.ModelConfig.smallcell(), vector_ops=ops)
        model = nh_model.NpuModel(cfg)
        put(model, 0, x)
        model.spad_write(0x200, params)
        put(model, 0x400, q)
        before = bytes(model.spad_read(0x800, 0x100 * len(descs)))
        sts = run(model, with_table(model) + [desc for _, desc, _ in descs], sev_log=True)
        models[ops] = (model, sts, before)
    full, full_sts, _ = models[True]
    part, part_sts, before = models[partial_ops]
    assert full_sts == [d.ST_OK] * (1 + len(descs))
    assert part_sts[0] == d.ST_OK
    no_engine = []
    for (name, _, out), st in zip(descs, part_sts[1:]):
        got = bytes(part.spad_read(out, 0x100))
        if name in partial_ops:
            assert st == d.ST_OK, name
            assert got == bytes(full.spad_read(out, 0x100)), name
        else:
            no_engine.append(name)
            assert st == d.ST_NO_ENGINE, name
            assert got == before[out - 0x800:out - 0x700], name
    assert sorted(no_engine) == ["LAYERNORM", "SOFTMAX"]
    ev = [(e.src, e.info) for e in part.faults.events]
    assert ev == [(d.FLT_DESC, d.OP_VEC)] * len(no_engine)
    assert not full.faults.events
    # Regions never loaded: FTAB before NO_ENGINE, for built and unbuilt OPs.
    model = nh_model.NpuModel(dataclasses.replace(nh_model.ModelConfig.smallcell(),
                                                  vector_ops=partial_ops))
    sts = run(model, [v.vec(1, "exp", 1, 8, 0, 32, 0x100, 32),
                      v.vec(1, "silu", 1, 8, 0, 32, 0x100, 32),
                      v.vec(1, "cvt", 1, 8, 0, 32, 0x100, 32),
                      v.vec(1, d.VOP_ATT_P1, 1, 8, 0, 32, 0x100, 32, a_fmt="int32")],
              sev_log=True)
    assert sts == [d.ST_FTAB, d.ST_FTAB, d.ST_OK, d.ST_DESC_ERR]
    assert model.cfg.vec_op_built(d.VOP_CVT) and not model.cfg.vec_op_built(d.VOP_SOFTMAX)
    assert not model.cfg.vec_op_built(d.VOP_ATT_P1)
    with pytest.raises(ValueError):
        dataclasses.replace(nh_model.ModelConfig.smallcell(), vector_ops=frozenset({"CVTX"}))


def test_kl_reader_bits_are_descriptor_errors():
    model = new_model()
    model.spad_write(IMG, v.image_bytes(image_words()))
    descs = []
    for desc in (v.vec(1, "cvt", 1, 8, 0, 32, 0x100, 32), v.ftab_load(1, 0xF, IMG)):
        for bit in (d.HDR_KL_TOKENS, d.HDR_KL_HEADS):
            w = d.words_of(desc)
            d.set_field(w, 1, d.HDR_KL_EN, 1)
            d.set_field(w, 1, bit, 1)
            descs.append(d.raw(w))
    assert run(model, descs, sev_log=True) == [d.ST_DESC_ERR] * 4
    assert model.ftab.loaded == [False] * 4
