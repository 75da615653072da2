"""Per-test cycle watchdog."""

import pyuvm
from cocotb.triggers import ClockCycles


class NhWatchdogExpired(Exception):
    """The test ran past its cycle limit."""


class NhWatchdog(pyuvm.uvm_component):
    """Fails the test when it runs ``limit`` core cycles (or a deadline set by
    ``arm``) without finishing. The exception raised in the run phase ends the
    simulation with a failure, so a hung design cannot stall the suite."""

    def __init__(self, name, parent, dut, clocks, limit):
        super().__init__(name, parent)
        self.dut = dut
        self.clocks = clocks
        self.limit = int(limit)
        # What the test waits for; named in the failure message.
        self.waiting_for = "the test body"

    async def run_phase(self):
        while True:
            await ClockCycles(self.dut.clk, 256)
            if self.clocks.cycle >= self.limit:
                raise NhWatchdogExpired(
                    f"test exceeded its limit of {self.limit} core cycles while waiting "
                    f"for {self.waiting_for}")

    def extend(self, cycles):
        """Allow ``cycles`` more core cycles from now."""
        self.limit = max(self.limit, self.clocks.cycle + int(cycles))
