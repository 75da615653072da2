"""Agent of one scratchpad client port (all lanes of dma, opa, opb, vec or
sel): drives each lane's requests from a queue, holding a request stable until
it is granted, and reports grants and response cycles to the scoreboard.

Timing: requests change just after the rising edge; grants and responses are
sampled at the falling edge (``c_req_ready`` is combinational from the
requests and registered state, settled by then).
"""

from collections import deque

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from spad_params import CLIENT_CODE

PERIOD_PS = 2500


class SpadClientAgent(pyuvm.uvm_component):
    """Lanes of one client, each with a request queue."""

    def __init__(self, name, parent, dut, params, client, scoreboard):
        super().__init__(name, parent)
        self.dut = dut
        self.p = params
        self.client = client
        self.code = CLIENT_CODE[client]
        self.n = params.lanes[client]
        self.aw = params.waddr_w
        self.sb = scoreboard
        self.queues = [deque() for _ in range(self.n)]
        self.wait = [0] * self.n
        self.cur = [None] * self.n
        self.grants = [0] * self.n
        self.sig = {k: getattr(dut, f"{client}_{k}") for k in (
            "req_valid", "req_ready", "req_write", "req_addr", "req_wdata", "req_wmask",
            "rsp_valid", "rsp_rdata", "rsp_poison")}
        self.pending_total = 0
        # (cycle, valid mask, addresses) of every cycle with a request, kept
        # only when a test asks for it (arbitration checks).
        self.valid_log = None
        self._drive_idle()

    def _drive_idle(self):
        self.sig["req_valid"].value = 0
        self.sig["req_write"].value = 0
        self.sig["req_addr"].value = 0
        self.sig["req_wdata"].value = 0
        self.sig["req_wmask"].value = 0

    def push(self, lane, req):
        self.queues[lane].append(req)
        self.pending_total += 1

    def flush(self):
        """Drop every queued and pending request (reset)."""
        for q in self.queues:
            q.clear()
        self.cur = [None] * self.n
        self.wait = [0] * self.n
        self.pending_total = 0

    def idle(self):
        return self.pending_total == 0

    def start(self):
        cocotb.start_soon(self._run())

    def _drive(self):
        valid = write = addr = wdata = wmask = 0
        for lane in range(self.n):
            if self.cur[lane] is None and self.queues[lane]:
                req = self.queues[lane][0]
                if self.wait[lane] < req.gap:
                    self.wait[lane] += 1
                    continue
                self.cur[lane] = self.queues[lane].popleft()
                self.wait[lane] = 0
            req = self.cur[lane]
            if req is None:
                continue
            valid |= 1 << lane
            write |= int(req.write) << lane
            addr |= req.addr << (lane * self.aw)
            wdata |= req.wdata << (lane * 64)
            wmask |= req.wmask << (lane * 8)
        self.sig["req_valid"].value = valid
        self.sig["req_write"].value = write
        self.sig["req_addr"].value = addr
        self.sig["req_wdata"].value = wdata
        self.sig["req_wmask"].value = wmask
        self.valid = valid

    async def _run(self):
        clk = self.dut.clk
        self.valid = 0
        while True:
            await RisingEdge(clk)
            self._drive()
            await FallingEdge(clk)
            cycle = int(cocotb.utils.get_sim_time("ps")) // PERIOD_PS
            ready = int(self.sig["req_ready"].value)
            if self.valid_log is not None and self.valid:
                self.valid_log.append(
                    (cycle, self.valid, [None if r is None else r.addr for r in self.cur]))
            if ready & ~self.valid:
                self.sb.error(f"{self.client}: c_req_ready {ready:#x} without valid "
                              f"{self.valid:#x} in cycle {cycle}")
            granted = ready & self.valid
            for lane in range(self.n):
                if (granted >> lane) & 1:
                    self.sb.grant(cycle, self.client, lane, self.cur[lane])
                    self.cur[lane] = None
                    self.grants[lane] += 1
                    self.pending_total -= 1
            rsp_valid = int(self.sig["rsp_valid"].value)
            if rsp_valid or self.sb.expecting(self.client):
                rdata = int(self.sig["rsp_rdata"].value) if rsp_valid else 0
                poison = int(self.sig["rsp_poison"].value) if rsp_valid else 0
                for lane in range(self.n):
                    self.sb.response_cycle(
                        cycle, self.client, lane, (rsp_valid >> lane) & 1,
                        (rdata >> (64 * lane)) & ((1 << 64) - 1), (poison >> lane) & 1)
