"""nh_axi4_chk stops the simulation with a_ar_align when ARADDR is not beat aligned."""

import cocotb
from cocotb.regression import SimFailure

from axi4_port import Axi4Port

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axi4_chk.a_ar_align:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await Axi4Port.started()
    await port.ar(0, 0x1001, 1)
    await port.idle(8)
