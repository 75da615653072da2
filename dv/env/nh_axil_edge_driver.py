"""AXI4-Lite manager on s_axil_* that places VALID on a chosen clk_reg edge."""

from cocotb.triggers import FallingEdge, RisingEdge


class NhAxilEdgeDriver:
    """Drives the AXI4-Lite port directly, one access at a time, counting
    ``clk_reg`` rising edges from the moment an access is started.

    ``read(addr, first_edge)`` and ``write(addr, value, first_edge)`` wait
    until ``first_edge - 1`` rising edges have passed, then drive ARVALID
    (AWVALID and WVALID together) high, so that the first edge at which the
    port samples VALID high is edge ``first_edge``; VALID is held until its
    handshake and dropped after it. RREADY and BREADY are held high. The
    port's outputs are sampled in the middle of each register cycle (at the
    falling edge before rising edge ``n``: the values that edge ``n``
    samples); ``samples`` lists per edge (edge, {signal: value}) with the
    READY and VALID levels and ``rst_reg`` of ``nh_npu_top`` (the port's
    synchronous reset as its logic sees it), from edge 1 of the access on.

    The other drivers of the port (cocotbext-axi's AxiLiteMaster) must be
    held off the bus while this one runs (``NhRegAgent.release_bus``).

    An access returns a dict: ``data`` and ``resp`` (None when no response
    came within ``limit`` edges), and the edges of each handshake
    (``ar``, ``aw``, ``w``, ``r``, ``b``).
    """

    SAMPLED = ("s_axil_arvalid", "s_axil_arready", "s_axil_awvalid", "s_axil_awready",
               "s_axil_wvalid", "s_axil_wready", "s_axil_rvalid", "s_axil_bvalid")

    def __init__(self, dut, limit=200):
        self.dut = dut
        self.clk = dut.clk_reg
        self.top = dut.u_top
        self.limit = int(limit)
        self.samples = []

    def idle(self):
        """VALID low on AW, W and AR, READY high on B and R."""
        dut = self.dut
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_arvalid.value = 0
        dut.s_axil_awprot.value = 0
        dut.s_axil_arprot.value = 0
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1

    async def _middle(self):
        """Wait for the middle of the register cycle: the falling edge, or
        nothing when clk_reg is already low (an access started in the second
        half of a cycle)."""
        if int(self.clk.value):
            await FallingEdge(self.clk)

    def _sample(self, edge):
        values = {name: int(getattr(self.dut, name).value) for name in self.SAMPLED}
        values["rst_reg"] = int(self.top.rst_reg.value)
        self.samples.append((edge, values))
        return values

    async def _edges(self, first_edge, start):
        """Wait for the edges before ``first_edge``, sampling each; then call
        ``start`` (which drives VALID) right after edge ``first_edge - 1``."""
        self.samples = []
        edge = 0
        while edge < first_edge - 1:
            await self._middle()
            self._sample(edge + 1)
            await RisingEdge(self.clk)
            edge += 1
        start()
        return edge

    async def read(self, addr, first_edge=1):
        dut = self.dut
        result = {"data": None, "resp": None, "ar": None, "r": None}

        def start():
            dut.s_axil_araddr.value = int(addr)
            dut.s_axil_arvalid.value = 1

        edge = await self._edges(first_edge, start)
        while edge < first_edge - 1 + self.limit:
            await self._middle()
            values = self._sample(edge + 1)
            rdata = int(dut.s_axil_rdata.value)
            rresp = int(dut.s_axil_rresp.value)
            await RisingEdge(self.clk)
            edge += 1
            if result["ar"] is None and values["s_axil_arready"]:
                result["ar"] = edge
                dut.s_axil_arvalid.value = 0
            if values["s_axil_rvalid"]:
                result["r"] = edge
                result["data"] = rdata
                result["resp"] = rresp
                return result
        return result

    async def write(self, addr, value, first_edge=1, strb=0xF):
        dut = self.dut
        result = {"resp": None, "aw": None, "w": None, "b": None}

        def start():
            dut.s_axil_awaddr.value = int(addr)
            dut.s_axil_wdata.value = int(value)
            dut.s_axil_wstrb.value = int(strb)
            dut.s_axil_awvalid.value = 1
            dut.s_axil_wvalid.value = 1

        edge = await self._edges(first_edge, start)
        while edge < first_edge - 1 + self.limit:
            await self._middle()
            values = self._sample(edge + 1)
            bresp = int(dut.s_axil_bresp.value)
            await RisingEdge(self.clk)
            edge += 1
            if result["aw"] is None and values["s_axil_awready"]:
                result["aw"] = edge
                dut.s_axil_awvalid.value = 0
            if result["w"] is None and values["s_axil_wready"]:
                result["w"] = edge
                dut.s_axil_wvalid.value = 0
            if values["s_axil_bvalid"]:
                result["b"] = edge
                result["resp"] = bresp
                return result
        return result
