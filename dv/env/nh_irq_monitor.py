"""Monitor of the interrupt and fatal-fault outputs."""

import cocotb
import pyuvm
from cocotb.triggers import Event


class NhIrqMonitor(pyuvm.uvm_component):
    """Records every change of irq_done, irq_fault and fault_fatal after reset
    with its core cycle, and lets a test wait for a level.

    ``events`` is a list of (cycle, name, level). ``rises(name)`` lists the
    cycles where that output went high.
    """

    NAMES = ("irq_done", "irq_fault", "fault_fatal")

    def __init__(self, name, parent, dut, clocks):
        super().__init__(name, parent)
        self.dut = dut
        self.clocks = clocks
        self.events = []
        self.level = {n: 0 for n in self.NAMES}
        self._change = Event()

    async def run_phase(self):
        for name in self.NAMES:
            cocotb.start_soon(self._watch(name))

    async def _watch(self, name):
        sig = getattr(self.dut, name)
        while True:
            await sig.value_change
            try:
                val = int(sig.value)
            except ValueError:
                val = 0
            if self.clocks.in_reset:
                self.level[name] = val
                continue
            if val != self.level[name]:
                self.level[name] = val
                self.events.append((self.clocks.cycle, name, val))
                self._change.set()

    def rises(self, name):
        return [c for c, n, v in self.events if n == name and v == 1]

    def clear(self):
        self.events.clear()

    async def wait_level(self, name, level=1):
        """Wait until ``name`` is at ``level`` (the test's watchdog bounds it)."""
        self.parent.watchdog.waiting_for = f"{name} to be {level}"
        while int(getattr(self.dut, name).value) != level:
            self._change.clear()
            await self._change.wait()
