"""Function-table loads, their descriptor errors and regions never loaded, on
the vector unit of this release (no VEC operations).

The steps of the function-table test, with the model's VEC operations off:
a legal VEC whose regions are loaded completes with NO_ENGINE and a DESC
event and writes nothing, while FTAB_LOAD, its descriptor errors and the
FTAB status and event of a VEC that needs a region never loaded are
checked as the specification defines them.
"""

import pyuvm

from env.nh_vec_ftab_steps import NhVecFtabSteps

SEED_VEC_FTAB_CHECKS = 0xF7AC


@pyuvm.test()
class TestVecFtabChecks(NhVecFtabSteps):
    """FTAB_LOAD, FTAB status and VEC checks without VEC operations."""

    SEED = SEED_VEC_FTAB_CHECKS
    VECTOR_OPS = False
