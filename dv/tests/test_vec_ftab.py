"""Function-table loads, their descriptor errors and regions never loaded.

Part one, default severities, after reset (no region loaded): a job runs an
EXP; it completes with status FTAB and an FTAB fault event whose info holds
the missing region mask and the OP (Descriptors, jobs and numerics, "VECTOR
commands", "Status and faults"), nothing is written, and the fault aborts
the job as its severity says: the ring state, fault record and IRQ_STATUS
must match the model. Part two, after RING_CTRL.restart, with DESC and FTAB
at log severity: FTAB_LOAD with REGIONS zero, a reserved control bit set
and an unaligned image address are descriptor errors; a load of RECIP alone
lets RECIP and CVT run while EXP, SOFTMAX, GELU, SILU, RSQRT and LAYERNORM
fail with FTAB and the masks of the regions they lack; a second load of
RSQRT_E and RSQRT_O (a packed image of two regions) then lets RSQRT and
LAYERNORM run. The job's record, the fault counts of DESC and FTAB, the
first-error capture and the memory image must match the model. Part three
loads all four regions and runs every function.
"""

import pyuvm

from env.nh_vec_ftab_steps import NhVecFtabSteps

SEED_VEC_FTAB = 0xF7AB


@pyuvm.test()
class TestVecFtab(NhVecFtabSteps):
    """FTAB_LOAD errors, partial loads and never-loaded regions."""

    SEED = SEED_VEC_FTAB
