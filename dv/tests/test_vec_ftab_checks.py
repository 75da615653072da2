"""Function-table loads, their descriptor errors and regions never loaded, on
the vector unit of this release (the VEC operations it builds).

The steps of the function-table test, with the model's VEC operations set
to those the release builds (``VEC_OPS_BUILT``: CVT, ADD, MUL, AFFINE,
REQUANT, EXP, RECIP, RSQRT, RMAX, RSUM): FTAB_LOAD, its descriptor errors
and the FTAB status and event of a VEC that needs a region never loaded are
checked as the specification defines them; a legal VEC of a built OP whose
regions are loaded completes OK with the model's results (RECIP, CVT, RSQRT
and, after the full load, EXP, RECIP, RSQRT); a legal VEC of one of the
other OPs (SILU, GELU, SOFTMAX, LAYERNORM) completes with NO_ENGINE and a
DESC event and writes nothing.
The model's statuses of every VEC and FTAB_LOAD are checked against that
list, and the memory image, the job records, the fault record and counts
against the model.

Changed since the vector unit ran no VEC operation (all legal VECs then
NO_ENGINE): CVT, EXP, RECIP and RSQRT became built, so their expected
statuses are OK and their results are checked in memory; the statuses after
the full load are checked too.
"""

import pyuvm

from env.nh_vec_ftab_steps import NhVecFtabSteps
from model import nh_vec

SEED_VEC_FTAB_CHECKS = 0xF7AC


@pyuvm.test()
class TestVecFtabChecks(NhVecFtabSteps):
    """FTAB_LOAD, FTAB status and VEC checks with the release's VEC operations."""

    SEED = SEED_VEC_FTAB_CHECKS
    VECTOR_OPS = nh_vec.VEC_OPS_BUILT
