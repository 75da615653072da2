"""Gather target (macrocell): 1,024 rows of 1 KiB gathered from 2,048 at a
memory latency of 100 cycles keep at least 90% of the read-data cycles
busy.

Software writes a keep list of 1,024 random indices of 2,048 (ascending)
into slot 0; one gather on channel 0 moves each listed 1 KiB row of a
token-major tensor (row stride 1 KiB plus 64 bytes, unaligned start). The
rows go to one 1 KiB scratchpad row (scratchpad row stride 0), since the
gathered megabyte is twice the scratchpad: the AXI traffic and the
scratchpad writes are those of a dense gather. Fixed read latency of 100
cycles, no R back-pressure. The figure is the tensor's R beats divided by
the cycles from its first AR to its last R beat, observed on the AXI
port, as for the 3-D DMA target; it is printed and must be at least 0.90.
The AR record must hold exactly the listed rows. The last row in the
scratchpad is copied out and the memory image checked against the model.
"""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.nh_mem_config import NhMemConfig
from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIG = "macrocell"
TIMEOUT_S = 1200
SEED_GATHER_TARGET = 0x9A40
TARGET_RATIO = 0.90
ROWS = 2048
KEPT = 1024
ROW_BYTES = 1024
MEM_RS = ROW_BYTES + 64


@pyuvm.test()
class TestGatherTarget(NhSelectTest):
    """Gather of 1,024 rows of 1 KiB, 100-cycle latency: R busy at least 90%."""

    SEED = SEED_GATHER_TARGET
    CYCLE_LIMIT = 600_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet(rd_lat=(100, 100), wr_lat=(10, 10))

    async def monitor_r(self, lo, hi):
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
        span = ROWS * MEM_RS
        src = self.builder.alloc(span + 64, align=4096, offset=32)
        self.builder.write(src, self.fill_random(span))
        indices = sorted(int(i) for i in self.rng.choice(ROWS, KEPT, replace=False))
        self.first_ar = None
        self.last_r = None
        self.r_beats = 0
        beat = self.cfg.beat_bytes
        job = 1
        body = [self.bytes_in(job, 1, D.keep_slot(indices, 1), self.slot_addr(0)), D.fence(job),
                D.dma(job, 0, "rd", src, 0x100, ROW_BYTES, rows=ROWS, mem_rs=MEM_RS, spad_rs=0,
                      gather=True, kl=0, kl_tokens=True)]
        out, _ = self.spad_out(job, 2, 0x100, ROW_BYTES, fence=True)
        body.append(out)
        first = len(self.mem.rd_log)
        mon = cocotb.start_soon(self.monitor_r(src - src % beat, src + span))
        rec, state = await self.run_job(job, body)
        mon.cancel()
        window = self.last_r - self.first_ar + 1 if self.first_ar is not None else 0
        ratio = self.r_beats / window if window else 0.0
        print(f"GATHER TARGET: {KEPT} of {ROWS} rows of {ROW_BYTES} bytes, {self.r_beats} R "
              f"beats in {window} cycles from the first AR to the last R beat: {ratio:.3f} "
              f"(target {TARGET_RATIO})")
        self.sb.expect(state != D.RING_ST_HALTED, "the gather job halted its ring")
        self.sb.expect(ratio >= TARGET_RATIO, f"R busy ratio {ratio:.3f} below {TARGET_RATIO}")
        rows = set()
        for b in self.mem.rd_log[first:]:
            if src - src % beat <= b["addr"] < src + span:
                rows.add((b["addr"] - src) // MEM_RS)
        self.sb.expect(rows == set(indices), f"the gather read {len(rows)} rows, "
                       f"{len(rows - set(indices))} of them not listed")
        self.check_all("memory after the gather target")
