"""nh_axi4_chk stops the simulation with a_r_outstanding when an R beat comes
for an ID with no burst."""

import cocotb
from cocotb.regression import SimFailure

from axi4_port import Axi4Port

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axi4_chk.a_r_outstanding:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await Axi4Port.started()
    await port.r_burst(2, 1)
    await port.idle(8)
