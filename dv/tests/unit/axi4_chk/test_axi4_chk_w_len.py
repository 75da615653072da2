"""nh_axi4_chk stops the simulation with a_w_len when WLAST comes on the first
beat of a two-beat burst."""

import cocotb
from cocotb.regression import SimFailure

from axi4_port import Axi4Port

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axi4_chk.a_w_len:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await Axi4Port.started()
    await port.aw(0, 0x1000, 2)
    await port.w_burst(2, last_at=0)
    await port.idle(8)
