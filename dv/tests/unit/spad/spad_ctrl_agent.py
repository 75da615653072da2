"""Agent of the scratchpad control port (register file side): scrub enable
and interval, error injection, client priorities; monitors ``inj_done`` and
``spad_init_done``."""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

PERIOD_PS = 2500


class SpadCtrlAgent(pyuvm.uvm_component):
    """Drives the control inputs just after a rising edge."""

    def __init__(self, name, parent, dut, params, scoreboard):
        super().__init__(name, parent)
        self.dut = dut
        self.p = params
        self.sb = scoreboard
        self.inj_done_cycles = []
        self.init_done_cycle = None
        self.init_fell = False
        self.in_reset = False
        dut.scrub_en.value = 0
        dut.scrub_interval.value = 0
        dut.inj_arm.value = 0
        dut.inj_bank_mode.value = 0
        dut.inj_double.value = 0
        dut.inj_bit0.value = 0
        dut.inj_bit1.value = 0
        dut.inj_addr.value = 0
        # A job runs throughout: fault events must name it.
        dut.job_active.value = 1
        dut.job_id.value = 0xA5

    def reset_monitor(self):
        """Forget inj_done pulses and the init-done cycle (a new reset)."""
        self.inj_done_cycles = []
        self.init_done_cycle = None
        self.init_fell = False
        self.in_reset = True

    def start(self):
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        while True:
            await FallingEdge(self.dut.clk)
            cycle = int(cocotb.utils.get_sim_time("ps")) // PERIOD_PS
            if int(self.dut.inj_done.value):
                self.inj_done_cycles.append(cycle)
            done = int(self.dut.spad_init_done.value)
            if done and self.init_done_cycle is None:
                self.init_done_cycle = cycle
            if self.in_reset:
                continue
            if not done and self.init_done_cycle is not None and not self.init_fell:
                self.init_fell = True
                self.sb.error(f"spad_init_done fell in cycle {cycle}")

    async def set_prio(self, prio):
        await RisingEdge(self.dut.clk)
        self.dut.spad_prio.value = self.p.prio_word(prio)

    async def set_scrub(self, enable, interval=0):
        await RisingEdge(self.dut.clk)
        self.dut.scrub_interval.value = interval
        self.dut.scrub_en.value = int(enable)

    async def arm(self, addr, bit0, bit1=0, double=False, bank_mode=False):
        """One inj_arm pulse; the reference arms in the same cycle."""
        await RisingEdge(self.dut.clk)
        self.dut.inj_bank_mode.value = int(bank_mode)
        self.dut.inj_double.value = int(double)
        self.dut.inj_bit0.value = bit0
        self.dut.inj_bit1.value = bit1
        self.dut.inj_addr.value = addr
        self.dut.inj_arm.value = 1
        self.sb.ref.arm(bank_mode, addr, double, bit0, bit1)
        await RisingEdge(self.dut.clk)
        self.dut.inj_arm.value = 0
