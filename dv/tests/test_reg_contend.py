"""A register read and a register write arriving together on an idle port.

Software on two processors may access the block at the same time, so the
AXI4-Lite port can see ARVALID and AWVALID (with WVALID) raised in the same
register clock cycle while no access is open. The port serves one access at
a time (the protocol checker's ``a_one_kind``), so one of the two waits.
The test starts a read and a write in the same cycle 64 times, at a register
clock ratio drawn from the seed, with random stalls on the five channels:

* a write of a random value to one RW register (INJ_ADDR or AXI_TIMEOUT,
  both without effect while no injection is armed and no burst is open)
  together with a read of the other: the read returns the value last
  written to it, the write is answered OKAY;
* every eighth pair reads an unmapped offset instead: the read is answered
  SLVERR and the write still lands.

Afterwards both registers read back their last values (register map: RW
fields), AXI_TIMEOUT is restored to 0, and a clean job completes.
"""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge
from cocotbext.axi.constants import AxiResp

from env.nh_base_test import NhBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_REG_CONTEND = 0x4C0D
PAIRS = 64
UNMAPPED = 0x0FC


@pyuvm.test()
class TestRegContend(NhBaseTest):
    """Simultaneous register read and write on an idle AXI4-Lite port."""

    SEED = SEED_REG_CONTEND
    CYCLE_LIMIT = 200_000
    CLOCK_RATIO = None
    REG_STALL = 0.15

    async def body(self):
        regs = (D.REG_INJ_ADDR, D.REG_AXI_TIMEOUT)
        last = {regs[0]: 0, regs[1]: 0}
        for i in range(PAIRS):
            wr_reg = regs[i % 2]
            rd_reg = regs[1 - i % 2]
            unmapped = i % 8 == 7
            if unmapped:
                rd_reg = UNMAPPED
            value = int(self.rng.integers(0, 1 << 32))
            # The AXI timer counts only while a burst is open; keep it large.
            if wr_reg == D.REG_AXI_TIMEOUT:
                value |= 1 << 31
            # Both requests start at the same register clock edge.
            await RisingEdge(self.dut.clk_reg)
            wtask = cocotb.start_soon(self.regs.write(wr_reg, value))
            rvalue, rresp = await self.regs.read(rd_reg)
            wresp = await wtask
            last[wr_reg] = value
            what = f"pair {i}: write 0x{wr_reg:03x} with read 0x{rd_reg:03x}"
            self.sb.expect(wresp == AxiResp.OKAY, f"{what}: write answered {wresp}")
            if unmapped:
                self.sb.expect(rresp == AxiResp.SLVERR,
                               f"{what}: unmapped read answered {rresp}")
            else:
                self.sb.expect(rresp == AxiResp.OKAY, f"{what}: read answered {rresp}")
                self.sb.expect(rvalue == last[rd_reg],
                               f"{what}: read {rvalue:#010x}, expected {last[rd_reg]:#010x}")
        for reg in regs:
            got = await self.regs.rd(reg)
            self.sb.expect(got == last[reg], f"0x{reg:03x} reads {got:#010x}, last written "
                           f"{last[reg]:#010x}")
        await self.regs.wr(D.REG_AXI_TIMEOUT, 0)
        await self.regs.wr(D.REG_INJ_ADDR, 0)
        descs, rec, _ = self.copy_job(0x61, 4 * self.cfg.beat_bytes)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec, 0x61, D.ST_OK)
        self.check_memory("memory after the clean job")
