"""The single-job top-level test on the synthesized smallcell netlist.

Runs the body of test_single_job (JOB_BEGIN, an unaligned DMA read into the
scratchpad, an unaligned DMA write back to memory, JOB_END with its record
and irq_done; memory image, record, ring registers and interrupt checked
against the reference model) unchanged, on the gate-level netlist in
Icarus. Two things differ from the RTL run, both forced by the simulator:
the initial state is the one nh_gls_run.py selects (flops random or X, RAM
words X), and the SystemVerilog protocol checkers are not bound (no bind or
concurrent assertions in Icarus); the unknown-value monitor (NhGlsXMon)
checks every output instead.
"""

import pyuvm

import env.nh_base_test as nh_base_test
from env.nh_env import NhEnv
from nh_gls_xmon import NhGlsXMon
from test_single_job import TestSingleJob

CONFIGS = ("smallcell",)


class NhGlsEnv(NhEnv):
    """The top-level environment with the unknown-value monitor in place of
    the bound protocol checkers."""

    def check_binds(self):
        self.logger.info("gate-level run: protocol checkers not bound; "
                         "unknown-value monitor on every output")

    def build_phase(self):
        super().build_phase()
        self.xmon = NhGlsXMon("xmon", self, self.dut, self.clocks)


@pyuvm.test()
class TestGlsSingleJob(TestSingleJob):
    """TestSingleJob in the gate-level environment."""

    def build_phase(self):
        # NhBaseTest.build_phase builds the environment by the name NhEnv of
        # its module: bind that name to the gate-level environment while it
        # runs, so that every other setting of the test stays as it is.
        saved = nh_base_test.NhEnv
        nh_base_test.NhEnv = NhGlsEnv
        try:
            super().build_phase()
        finally:
            nh_base_test.NhEnv = saved
