"""nh_axi4_chk stops the simulation with a_ar_4k when a read burst crosses a 4 KiB boundary."""

import cocotb
from cocotb.regression import SimFailure

from axi4_port import Axi4Port

CONFIGS = ("smallcell",)
# The runner passes the test only when this assertion fired.
EXPECT_LOG = "Assertion failed in nh_axi4_chk.a_ar_4k:"


@cocotb.test(expect_error=SimFailure)
async def violation(dut):
    port = await Axi4Port.started()
    await port.ar(0, 0x2000 - port.beat, 2)
    await port.idle(8)
