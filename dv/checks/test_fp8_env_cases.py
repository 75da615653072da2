"""The FP8 operand cases of the environment against the model, without RTL.

``env.nh_fp8_array_case.NhFp8ArrayCase`` builds the FP8 MATMUL, CONV and
DWCONV jobs of the top-level FP8 tests and checks their stored results
against float64 NumPy (ml_dtypes decoding) and onnxruntime (its own FP8
Cast). Here each case runs through the model alone (the builder writes the
model's memory, the model executes the ring): the model's results must
pass both checks, so the references and the model agree; and the results
of a model whose FP8 widening is wrong (E4M3 and E5M2 swapped, E4M3
subnormals flushed to zero as the BF16 DAZ would, NaN taken as a number)
must fail them, so the checks can fail.
"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env.nh_fp8_array_case import NhFp8ArrayCase  # noqa: E402
from env.nh_job_builder import NhJobBuilder  # noqa: E402
from model import nh_desc as D  # noqa: E402
from model import nh_fp  # noqa: E402
from model import nh_model  # noqa: E402

SEED = 0xF8E0
RING = 256


def run_cases(kind, fmt, seed, count, **fields):
    """(cases, failures of the float64 check, failures of the onnxruntime
    check, statuses) of ``count`` random cases run through the model."""
    rng = np.random.default_rng(seed)
    cfg = nh_model.ModelConfig.smallcell(mem_size=16 << 20)
    model = nh_model.NpuModel(cfg)
    builder = NhJobBuilder([model], ring_sizes=(RING, 16), mem_size=16 << 20)
    model.setup_ring(0, builder.RING0_BASE, RING)
    bad64 = bad_ort = 0
    statuses = []
    cases = []
    for i in range(count):
        p = NhFp8ArrayCase.fp8_params(kind, rng, cfg, fmt, **fields)
        case = NhFp8ArrayCase(kind, rng, p)
        case.place(builder, 0, cfg.spad_bytes)
        descs, _ = builder.job(i + 1, case.descriptors(i + 1))
        model.doorbell(0, builder.push(0, descs))
        model.run()
        statuses.append([x.status for x in model.log
                         if x.op in ("MATMUL", "CONV", "DWCONV")][-1])
        raw = bytes(model.mem[case.c_mem:case.c_mem + case.m_rows * case.out_width()])
        bad64 += case.check_output(raw)
        bad_ort += case.check_output(raw, onnx=True)
        cases.append(case)
    return cases, bad64, bad_ort, statuses


@pytest.mark.parametrize("fmt", ["e4m3", "e5m2"])
@pytest.mark.parametrize("kind,fields", [
    ("matmul", {}), ("matmul", {"specials": 3}), ("conv", {"specials": 2}),
    ("dwconv", {"specials": 2})])
def test_model_passes_case_checks(fmt, kind, fields):
    cases, bad64, bad_ort, statuses = run_cases(kind, fmt, SEED, 4, **fields)
    assert statuses == [D.ST_OK] * len(cases)
    assert bad64 == 0 and bad_ort == 0
    if fields.get("specials"):
        assert sum(c.non_finite_results() for c in cases) > 0


def _mutant(kind):
    orig = nh_fp.fp8_to_bf16

    def widen(codes, in_fmt):
        codes = np.asarray(codes, dtype=np.uint8)
        if kind == "swap":
            other = D.FMT_FP8E5M2 if in_fmt == D.FMT_FP8E4M3 else D.FMT_FP8E4M3
            return orig(codes, other)
        if kind == "daz":
            mbits = 3 if in_fmt == D.FMT_FP8E4M3 else 2
            sub = ((codes & 0x7F) >> mbits) == 0
            return orig(np.where(sub, codes & 0x80, codes).astype(np.uint8), in_fmt)
        out = orig(codes, in_fmt)  # "nan": NaN as the largest BF16 finite value
        return np.where(out == nh_fp.BF16_QNAN, 0x7F7F, out).astype(np.uint16)

    return widen


@pytest.mark.parametrize("mutant,fmt,fields", [
    ("swap", "e4m3", {}), ("swap", "e5m2", {}),
    ("daz", "e4m3", {"exp_spread": None}),
    ("nan", "e4m3", {"specials": 3}), ("nan", "e5m2", {"specials": 3})])
def test_case_checks_fail_on_wrong_widening(monkeypatch, mutant, fmt, fields):
    monkeypatch.setattr(nh_fp, "fp8_to_bf16", _mutant(mutant))
    _, bad64, bad_ort, _ = run_cases("matmul", fmt, SEED + 1, 3, **fields)
    assert bad64 > 0 and bad_ort > 0
