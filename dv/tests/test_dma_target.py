"""DMA target (macrocell): a 3-D read at 100-cycle memory latency keeps at
least 90% of the read-data cycles busy.

One channel reads 17 planes of 16 rows of 256 bytes (68 KiB) at a
non-contiguous row stride and plane stride from an unaligned start, with a
fixed 100-cycle read latency and no R back-pressure. The figure is R beats
of the transfer divided by the cycles from its first AR to its last R beat,
observed on the AXI port; it is printed and must be at least 0.90. The data
is then written back and the memory image checked against the model.
"""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIG = "macrocell"
SEED_DMA_TARGET = 0x9000
TARGET_RATIO = 0.90
ROW_BYTES = 256
ROWS = 16
PLANES = 17
MEM_RS = 320
MEM_PS = ROWS * MEM_RS + 192


@pyuvm.test()
class TestDmaTarget(NhBaseTest):
    """3-D read, 100-cycle latency: R busy at least 90%."""

    SEED = SEED_DMA_TARGET
    CYCLE_LIMIT = 300_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet(rd_lat=(100, 100), wr_lat=(10, 10))

    async def monitor_r(self, lo, hi):
        """Cycles of R handshakes of bursts that read [lo, hi)."""
        ids = {}
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            if int(self.dut.m_axi_arvalid.value) and int(self.dut.m_axi_arready.value):
                addr = int(self.dut.m_axi_araddr.value)
                ids[int(self.dut.m_axi_arid.value)] = lo <= addr < hi
                if lo <= addr < hi and self.first_ar is None:
                    self.first_ar = self.cycle
            if int(self.dut.m_axi_rvalid.value) and int(self.dut.m_axi_rready.value):
                if ids.get(int(self.dut.m_axi_rid.value)):
                    self.r_beats += 1
                    self.last_r = self.cycle

    async def body(self):
        span = (PLANES - 1) * MEM_PS + ROWS * MEM_RS
        src = self.builder.alloc(span + 64, align=4096, offset=5)
        self.builder.write(src, self.fill_random(span))
        total = ROW_BYTES * ROWS * PLANES
        spad = 0x100
        self.first_ar = None
        self.last_r = None
        self.r_beats = 0
        mon = cocotb.start_soon(self.monitor_r(src - src % self.cfg.beat_bytes, src + span))
        d1, r1 = self.builder.job(1, [
            D.dma(1, 0, "rd", src, spad, ROW_BYTES, rows=ROWS, planes=PLANES, mem_rs=MEM_RS,
                  mem_ps=MEM_PS, spad_rs=ROW_BYTES, spad_ps=ROWS * ROW_BYTES)])
        await self.submit(0, d1)
        await self.wait_ring(0)
        mon.cancel()
        window = self.last_r - self.first_ar + 1 if self.first_ar is not None else 0
        ratio = self.r_beats / window if window else 0.0
        print(f"DMA TARGET: {total} bytes, {self.r_beats} R beats in {window} cycles from the "
              f"first AR to the last R beat: {ratio:.3f} (target {TARGET_RATIO})")
        self.logger.info(f"DMA read busy ratio {ratio:.3f}")
        self.sb.expect(total >= 64 * 1024, "transfer below 64 KiB")
        self.sb.expect(ratio >= TARGET_RATIO, f"R busy ratio {ratio:.3f} below {TARGET_RATIO}")
        dst = self.builder.alloc(total)
        d2, r2 = self.builder.job(2, [D.dma(2, 1, "wr", dst, spad, total // 64, rows=64,
                                            mem_rs=total // 64, spad_rs=total // 64)])
        await self.submit(0, d2)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(r1, 1, D.ST_OK)
        self.check_record(r2, 2, D.ST_OK)
        self.check_memory()
