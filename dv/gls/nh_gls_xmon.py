"""Unknown-value monitor of the top-level outputs in gate-level simulation."""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

# Control outputs of each clock domain: known in every cycle out of reset.
CORE_CONTROL = ("m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid",
                "m_axi_rready", "irq_done", "irq_fault", "fault_fatal")
REG_CONTROL = ("s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready",
               "s_axil_rvalid")
# Payload outputs: known in every cycle in which their VALID is high.
CORE_PAYLOAD = {
    "m_axi_awvalid": ("m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize",
                      "m_axi_awburst", "m_axi_awlock", "m_axi_awcache", "m_axi_awprot",
                      "m_axi_awqos"),
    "m_axi_wvalid": ("m_axi_wstrb", "m_axi_wlast"),
    "m_axi_arvalid": ("m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize",
                      "m_axi_arburst", "m_axi_arlock", "m_axi_arcache", "m_axi_arprot",
                      "m_axi_arqos"),
}
REG_PAYLOAD = {
    "s_axil_bvalid": ("s_axil_bresp",),
    "s_axil_rvalid": ("s_axil_rdata", "s_axil_rresp"),
}


class NhGlsXMon(pyuvm.uvm_component):
    """Checks, at the falling edge of each clock after reset (the netlist has
    no delays, so every output has settled), that the control outputs of the
    clock's domain are 0 or 1, and that the payload of each channel whose
    VALID is high is known: WDATA in each byte lane whose WSTRB bit is set,
    every other payload whole. The protocol checkers of the RTL runs are
    SystemVerilog bound by ``bind``, which the gate-level simulator does not
    run; this monitor stands beside the memory agent's own checks.

    ``errors`` holds the first ``MAX_ERRORS`` unknown samples as text;
    ``samples`` counts the cycles checked per clock. ``check_phase`` fails
    the test on any unknown sample, and when no cycle was checked.
    """

    MAX_ERRORS = 32

    def __init__(self, name, parent, dut, clocks):
        super().__init__(name, parent)
        self.dut = dut
        self.clocks = clocks
        self.errors = []
        self.unknown = 0
        self.samples = {"clk": 0, "clk_reg": 0}

    async def run_phase(self):
        cocotb.start_soon(self._watch(self.dut.clk, "clk", CORE_CONTROL, CORE_PAYLOAD))
        cocotb.start_soon(self._watch(self.dut.clk_reg, "clk_reg", REG_CONTROL, REG_PAYLOAD))

    def _error(self, clock, name, value):
        self.unknown += 1
        if len(self.errors) < self.MAX_ERRORS:
            text = f"core cycle {self.clocks.cycle} ({clock}): {name} = {value}"
            self.errors.append(text)
            # Logged at once as well: an unknown VALID or READY may stop the
            # bus drivers, and with them the test, before check_phase.
            self.logger.error(f"unknown output: {text}")

    async def _watch(self, clock, label, control, payload):
        edge = FallingEdge(clock)
        while True:
            await edge
            if self.clocks.in_reset:
                continue
            self.samples[label] += 1
            for name in control:
                value = getattr(self.dut, name).value
                if not value.is_resolvable:
                    self._error(label, name, value)
            for valid, names in payload.items():
                if str(getattr(self.dut, valid).value) != "1":
                    continue
                for name in names:
                    value = getattr(self.dut, name).value
                    if not value.is_resolvable:
                        self._error(label, f"{name} with {valid} high", value)
            if label == "clk" and str(self.dut.m_axi_wvalid.value) == "1":
                self._check_wdata(label)

    def _check_wdata(self, label):
        strb = self.dut.m_axi_wstrb.value
        if not strb.is_resolvable:
            return
        strb = int(strb)
        # LogicArray strings are most significant bit first.
        data = str(self.dut.m_axi_wdata.value)
        lanes = len(data) // 8
        for lane in range(lanes):
            text = data[len(data) - 8 * (lane + 1):len(data) - 8 * lane]
            if strb >> lane & 1 and any(c not in "01" for c in text):
                self._error(label, f"m_axi_wdata byte {lane} with its WSTRB bit set", text)

    def report_phase(self):
        self.logger.info(f"unknown-value monitor: {self.samples['clk']} core and "
                         f"{self.samples['clk_reg']} register cycles checked, "
                         f"{self.unknown} unknown samples")

    def check_phase(self):
        if self.unknown:
            raise AssertionError(f"unknown-value monitor: {self.unknown} unknown samples; "
                                 f"first: {self.errors[0]}")
        if not self.samples["clk"] or not self.samples["clk_reg"]:
            raise AssertionError("unknown-value monitor: no cycle out of reset was checked")
