"""nh_axi4_chk stops the simulation with a_ar_id_free when an ARID is reused
while its burst is outstanding."""

import cocotb
from cocotb.regression import SimFailure

from axi4_port import Axi4Port

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axi4_chk.a_ar_id_free:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await Axi4Port.started()
    await port.ar(1, 0x1000, 2)
    await port.ar(1, 0x2000, 1)
    await port.idle(8)
