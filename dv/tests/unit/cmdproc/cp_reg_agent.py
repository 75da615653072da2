"""Agent of the register file side of the command processor (Register file
to command processor): drives the ring registers, the enables, the abort,
restart and injection pulses and the quiesce limit as levels and pulses,
and monitors the status outputs every cycle (ring consumer indices and
states, busy, job, aborting, the done, progress and injection pulses). The
consumer index of a ring advances by one per retirement and at most one
ring retires per cycle, except at an abort flush, where the aborted ring's
index jumps to its producer index."""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from model import nh_desc as D


class CpRegAgent(pyuvm.uvm_component):
    """Register writes take effect at the next rising edge."""

    def __init__(self, name, parent, dut, clocks, sb):
        super().__init__(name, parent)
        self.dut = dut
        self.clocks = clocks
        self.sb = sb
        self.base = [0, 0]
        self.size = [1, 1]
        self.prod = [0, 0]
        self.enable = [0, 0]
        self.cons = [0, 0]
        self.state = [0, 0]
        self.status = {}
        self.irq_done = []
        self.inj_done = []
        self.progress = 0
        self.prod_log = [[], []]  # (cycle, prod)
        self.cons_log = [[], []]  # (cycle, cons)
        self.state_log = [[], []]
        self.aborting_log = []
        self.flush_jump = 0
        self._pulses = {}
        dut.ctrl_enable.value = 0
        dut.sw_abort.value = 0
        dut.ring_base.value = 0
        dut.ring_size.value = (1 << 16) | 1
        dut.ring_prod.value = 0
        dut.ring_enable.value = 0
        dut.ring_restart.value = 0
        dut.cmdq_inj_arm.value = 0
        dut.cmdq_inj_word.value = 0
        dut.cmdq_inj_bit.value = 0
        dut.quiesce_limit.value = 0
        dut.spad_init_done.value = 0

    def start(self):
        cocotb.start_soon(self._monitor())

    def _drive_rings(self):
        d = self.dut
        d.ring_base.value = self.base[0] | (self.base[1] << D.AXI_ADDR_W)
        d.ring_size.value = self.size[0] | (self.size[1] << 16)
        d.ring_prod.value = self.prod[0] | (self.prod[1] << 16)
        d.ring_enable.value = self.enable[0] | (self.enable[1] << 1)

    async def setup_ring(self, ring, base, size, enable=True):
        await RisingEdge(self.dut.clk)
        self.base[ring] = base
        self.size[ring] = size
        self.enable[ring] = int(enable)
        self._drive_rings()

    async def set_enable(self, ring, enable):
        await RisingEdge(self.dut.clk)
        self.enable[ring] = int(enable)
        self._drive_rings()

    async def set_prod(self, ring, prod):
        await RisingEdge(self.dut.clk)
        self.prod[ring] = prod & 0xFFFF
        self.prod_log[ring].append((self.clocks.cycle, self.prod[ring]))
        self._drive_rings()

    async def set_level(self, name, value):
        await RisingEdge(self.dut.clk)
        getattr(self.dut, name).value = value

    async def pulse(self, name, value=1):
        await RisingEdge(self.dut.clk)
        sig = getattr(self.dut, name)
        sig.value = value
        await RisingEdge(self.dut.clk)
        sig.value = 0

    async def restart(self, ring):
        await self.pulse("ring_restart", 1 << ring)

    async def sw_abort(self):
        await self.pulse("sw_abort")

    async def inject(self, word, bit):
        await RisingEdge(self.dut.clk)
        self.dut.cmdq_inj_word.value = word
        self.dut.cmdq_inj_bit.value = bit
        await self.pulse("cmdq_inj_arm")

    def prod_at(self, ring, cycle):
        """Producer index driven at ``cycle``."""
        value = 0
        for c, p in self.prod_log[ring]:
            if c <= cycle:
                value = p
        return value

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.clocks.in_reset:
                continue
            cycle = self.clocks.cycle
            cons_all = int(dut.ring_cons.value)
            state_all = int(dut.ring_state.value)
            advanced = 0
            for r in range(2):
                cons = (cons_all >> (16 * r)) & 0xFFFF
                state = (state_all >> (2 * r)) & 3
                if cons != self.cons[r]:
                    step = (cons - self.cons[r]) % max(1, self.size[r])
                    if step == 1:
                        advanced += 1
                        self.sb.retired(r, self.cons[r], cycle)
                    elif cons == self.prod[r]:
                        self.flush_jump += 1
                        self.sb.cons_jump(r, self.cons[r], cons, cycle)
                    else:
                        self.sb.error(f"ring {r}: RING_CONS {self.cons[r]} -> {cons} in cycle "
                                      f"{cycle} (neither one retirement nor the producer index)")
                    self.cons[r] = cons
                    self.cons_log[r].append((cycle, cons))
                if state != self.state[r]:
                    self.state[r] = state
                    self.state_log[r].append((cycle, state))
            if advanced > 1:
                self.sb.error(f"two retirements in cycle {cycle}")
            st = {
                "busy": int(dut.cp_busy.value),
                "job_active": int(dut.cp_job_active.value),
                "job_id": int(dut.cp_job_id.value),
                "aborting": int(dut.cp_aborting.value),
            }
            if st["aborting"] and not self.status.get("aborting"):
                self.aborting_log.append(cycle)
            self.status = st
            if int(dut.cp_irq_done.value):
                self.irq_done.append(cycle)
                self.sb.irq_done(cycle)
            if int(dut.cmdq_inj_done.value):
                self.inj_done.append(cycle)
            if int(dut.cp_progress.value):
                self.progress += 1
