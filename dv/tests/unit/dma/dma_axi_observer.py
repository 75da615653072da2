"""Observer of the AXI4 channels and of the DMA's scratchpad requests, for
the ordering, ID-pool, throughput and abort checks: when each AR and AW
handshake happened and since when its VALID had been high, every W beat's
cycle, WSTRB and since when its WVALID had been high, every R beat (cycle,
ID, RLAST) and B response, the cycles with RVALID high and RREADY low,
every scratchpad write grant of the DMA lanes, and the performance pulses."""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge


class DmaAxiObserver(pyuvm.uvm_component):
    """Samples at the falling edge, after the rising-edge updates."""

    def __init__(self, name, parent, dut, clocks):
        super().__init__(name, parent)
        self.dut = dut
        self.clocks = clocks
        self.ar = []
        self.aw = []
        self.w = []
        self.spad_writes = []
        self.r = []
        self.b = []
        self.rready_low = 0
        self._ar_since = None
        self._aw_since = None
        # Performance pulses of the register file (Performance counters):
        # counted against the handshakes and AR stall cycles seen here.
        self.perf = {"axi_rd_beat": 0, "axi_wr_beat": 0, "axi_ar_stall": 0}
        self.ar_stall_cycles = 0
        self._w_since = None

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        d = self.dut
        was_in_reset = True
        while True:
            await FallingEdge(d.clk)
            if self.clocks.in_reset:
                # The pulses are registered: a handshake in the last cycle
                # before a reset reports its pulse in the first reset cycle.
                if not was_in_reset:
                    for name in self.perf:
                        self.perf[name] += int(getattr(d, name).value)
                was_in_reset = True
                continue
            was_in_reset = False
            cycle = self.clocks.cycle
            for name in self.perf:
                self.perf[name] += int(getattr(d, name).value)
            if int(d.m_axi_arvalid.value) and not int(d.m_axi_arready.value):
                self.ar_stall_cycles += 1
            if int(d.m_axi_arvalid.value):
                if self._ar_since is None:
                    self._ar_since = cycle
                if int(d.m_axi_arready.value):
                    self.ar.append((cycle, self._ar_since, int(d.m_axi_arid.value),
                                    int(d.m_axi_araddr.value), int(d.m_axi_arlen.value) + 1))
                    self._ar_since = None
            if int(d.m_axi_awvalid.value):
                if self._aw_since is None:
                    self._aw_since = cycle
                if int(d.m_axi_awready.value):
                    self.aw.append((cycle, self._aw_since, int(d.m_axi_awid.value),
                                    int(d.m_axi_awaddr.value), int(d.m_axi_awlen.value) + 1))
                    self._aw_since = None
            if int(d.m_axi_wvalid.value):
                if self._w_since is None:
                    self._w_since = cycle
                if int(d.m_axi_wready.value):
                    self.w.append((cycle, int(d.m_axi_wstrb.value), self._w_since))
                    self._w_since = None
            if int(d.m_axi_rvalid.value):
                if int(d.m_axi_rready.value):
                    self.r.append((cycle, int(d.m_axi_rid.value), int(d.m_axi_rlast.value)))
                else:
                    self.rready_low += 1
            if int(d.m_axi_bvalid.value) and int(d.m_axi_bready.value):
                self.b.append((cycle, int(d.m_axi_bid.value)))
            grant = int(d.dma_req_valid.value) & int(d.dma_req_ready.value) \
                & int(d.dma_req_write.value)
            if grant:
                self.spad_writes.append((cycle, grant))
