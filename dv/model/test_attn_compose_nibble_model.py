"""Composition self-test of the progressive-precision sub-commands: the
attention sequencer page's single-query sequence with NIBBLE (high-plane
QK^T with A_PLANE 1, pass 1, ATT_FLAG, then for each flagged head the
low-plane refetch KL, LA with A_PLANE 2, the ATT_P1 rerun R1 with B_MODE 1
and its own P2, the unflagged heads' P2 and PV, the late PV stream and
IMP), run by the model's own DMA, MATMUL and VEC semantics, against the
model's ATTN on the same inputs (output rows, token and head tables, bit
for bit). The case has flagged and unflagged heads.

Run: python3 -m pytest -q dv/model/test_attn_compose_nibble_model.py
"""

import sys
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from model import test_attn_compose_model as tc  # noqa: E402


@pytest.mark.parametrize("name, kw", [
    ("nibble, keep list, IMP_EN", dict(seed=5, h=4, dim=16, t=24, nibble=True, imp=True,
                                       tokens=list(range(1, 24, 2)), l_thr=1.3)),
    ("nibble dense, three chunks", dict(seed=6, h=3, dim=32, t=20, nibble=True, l_thr=2.3)),
])
def test_nibble_subcommands_compose_to_attn(name, kw):
    case = tc.Case(**kw)
    a = tc.run_attn(case)
    flags_attn = a.attn_last.flags.reshape(-1)
    assert flags_attn.any() and not flags_attn.all(), "the case needs flagged and unflagged heads"
    b, plan, flags = tc.run_subcommands(case)
    heads = [x for x in range(case.h) if plan.km >> x & 1]
    assert flags == sum(1 << int(heads[i]) for i in np.flatnonzero(flags_attn))
    tc.compare(case, a, b)
