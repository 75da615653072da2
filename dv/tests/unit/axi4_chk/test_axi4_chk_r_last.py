"""nh_axi4_chk stops the simulation with a_r_last when RLAST comes on the
second beat of a four-beat burst."""

import cocotb
from cocotb.regression import SimFailure

from axi4_port import Axi4Port

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axi4_chk.a_r_last:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await Axi4Port.started()
    await port.ar(0, 0x1000, 4)
    await port.r_beat(0, False)
    await port.r_beat(0, True)
    await port.idle(8)
