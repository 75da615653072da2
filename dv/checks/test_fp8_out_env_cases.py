"""The FP8-output cases of the environment against the model, without RTL.

``env.nh_fp8_out_test.NhFp8OutTest`` runs each FP8-output ARRAY case with
its FP32 twin and checks the FP8 result against the table conversion of
the twin's stored FP32 value, and both against float64 NumPy (and
onnxruntime); its directed jobs use the boundary values of
``env.nh_fp8_out.fp8_targets``. Here the cases run through the model
alone (the builder writes the model's memory, the model executes the
ring): the model's results must pass every check; and a model whose FP8
conversion is wrong must fail the twin check, in each of these ways:
overflow to NaN or infinity (the ml_dtypes casts), a rounding through BF16
first (double rounding), subnormal results flushed to zero, ties rounded
away from zero, NaN stored with its sign. The directed targets must tell
each of those conversions from the rules, in both formats.
"""

import sys
import types
from pathlib import Path

import ml_dtypes
import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import nh_fp8_out  # noqa: E402
from env.nh_fp8_array_case import NhFp8ArrayCase  # noqa: E402
from env.nh_fp8_out_test import place_twin, read_out, twin_descriptors  # noqa: E402
from env.nh_fp_array_case import NhFpArrayCase  # noqa: E402
from env.nh_job_builder import NhJobBuilder  # noqa: E402
from model import nh_desc as D  # noqa: E402
from model import nh_fp  # noqa: E402
from model import nh_model  # noqa: E402

SEED = 0xF8E1
RING = 256
RIGHT = nh_fp.fp32_to_fp8


def _case(rng, cfg, kind, in_name, fmt):
    fields = dict(out_fmt=fmt, clip=None)
    if in_name in ("int8", "bf16"):
        p = NhFpArrayCase.fp_params(kind, rng, cfg, in_fmt=in_name, limits={"c": 12}, **fields)
        return NhFpArrayCase(kind, rng, p)
    p = NhFp8ArrayCase.fp8_params(kind, rng, cfg, in_name, limits={"c": 12}, specials=2,
                                  **fields)
    return NhFp8ArrayCase(kind, rng, p)


def run_cases(seed, kinds=("matmul", "conv"), c_trans=False):
    """(twin mismatches, float64 failures of the FP8 results, statuses,
    boundary classes) of one case per input format, kind and FP8 format."""
    rng = np.random.default_rng(seed)
    cfg = nh_model.ModelConfig.smallcell(mem_size=16 << 20)
    model = nh_model.NpuModel(cfg)
    builder = NhJobBuilder([model], ring_sizes=(RING, 16), mem_size=16 << 20)
    model.setup_ring(0, builder.RING0_BASE, RING)
    mem = types.SimpleNamespace(read_bytes=lambda a, n: bytes(model.mem[a:a + n]))
    wrong = bad64 = 0
    statuses, classes = [], {}
    job = 1
    for kind in kinds:
        for in_name in ("int8", "bf16", "e4m3", "e5m2"):
            for fmt in nh_fp8_out.FP8_OUTS:
                case = _case(rng, cfg, kind, in_name, fmt)
                case.p["c_trans"] = c_trans and kind == "matmul"
                place_twin(builder, cfg.spad_bytes, case)
                descs, _ = builder.job(job, twin_descriptors(case, job))
                model.doorbell(0, builder.push(0, descs))
                model.run()
                statuses += [x.status for x in model.log
                             if x.op in ("MATMUL", "CONV", "DWCONV")][-2:]
                codes = read_out(mem, case, 1)
                v32 = read_out(mem, case.twin, 4).view("<u4")
                wrong += int((codes != nh_fp8_out.table_codes(v32, fmt)).sum())
                bad64 += case.check_output(codes.tobytes())
                nh_fp8_out.add_classes(classes, nh_fp8_out.fp8_out_classes(v32, fmt))
                job += 1
    return wrong, bad64, statuses, classes


@pytest.mark.parametrize("c_trans", [False, True])
def test_model_passes_case_checks(c_trans):
    wrong, bad64, statuses, classes = run_cases(SEED, c_trans=c_trans)
    assert statuses == [D.ST_OK] * len(statuses) and statuses
    assert wrong == 0 and bad64 == 0
    assert classes["saturated"] and classes["subnormal"] and classes["nan"]


def _mutant(kind):
    """A wrong FP32-to-FP8 conversion of the kind named."""

    def convert(bits, fmt):
        bits = np.asarray(bits, dtype=np.uint32)
        out = RIGHT(bits, fmt)
        if kind == "overflow":
            dtype = nh_fp8_out.FP8_DTYPES[fmt]
            with np.errstate(all="ignore"):
                return bits.view(np.float32).astype(dtype).view(np.uint8)
        if kind == "bf16":
            return RIGHT(nh_fp.bf16_to_fp32(nh_fp.fp32_to_bf16(bits)), fmt)
        if kind == "ftz":
            mbits = nh_fp8_out.FP8_MBITS[fmt]
            sub = ((out & 0x7F) >> mbits) == 0
            return np.where(sub, out & 0x80, out).astype(np.uint8)
        if kind == "away":
            x = bits.view(np.float32)
            with np.errstate(all="ignore"):
                up = np.nextafter(x, np.copysign(np.float32(np.inf), x)).astype(np.float32)
            tie = nh_fp8_out.fp8_out_classes_mask(bits, fmt)
            return np.where(tie, RIGHT(up.view(np.uint32), fmt), out).astype(np.uint8)
        # "nan_sign": NaN keeps the sign of the FP32 NaN.
        return np.where(out == 0x7F, 0x7F | ((bits >> 24) & 0x80), out).astype(np.uint8)

    return convert


MUTANTS = ("overflow", "bf16", "ftz", "away", "nan_sign")


@pytest.mark.parametrize("mutant", MUTANTS)
def test_targets_tell_each_wrong_conversion(mutant):
    """The directed targets give a different code under each wrong
    conversion, in both formats."""
    targets = nh_fp8_out.fp8_targets().view(np.uint32)
    with np.errstate(invalid="ignore"):
        nan_neg = np.array([-np.nan], np.float32).view(np.uint32)
    targets = np.concatenate([targets, nan_neg])
    for fmt in nh_fp8_out.FP8_OUTS:
        right = nh_fp8_out.table_codes(targets, fmt)
        assert np.any(_mutant(mutant)(targets, fmt) != right), (mutant, fmt)


@pytest.mark.parametrize("mutant", ("overflow", "ftz"))
def test_case_checks_fail_on_wrong_conversion(monkeypatch, mutant):
    """The random cases' twin check (and the float64 bound) fail when the
    model's conversion saturates wrongly or flushes subnormals."""
    monkeypatch.setattr(nh_fp, "fp32_to_fp8", _mutant(mutant))
    wrong, bad64, _, _ = run_cases(SEED + 1, kinds=("matmul",))
    assert wrong > 0 and bad64 > 0


def test_ml_dtypes_overflow_is_what_the_mutant_does():
    """The overflow mutant is ml_dtypes' behaviour: E4M3 overflow to NaN,
    E5M2 to infinity."""
    big = np.array([1e6], np.float32)
    assert np.isnan(big.astype(ml_dtypes.float8_e4m3fn).astype(np.float32)[0])
    assert np.isinf(big.astype(ml_dtypes.float8_e5m2).astype(np.float32)[0])
