"""Engine issue port driver, completion and fault monitor of the SELECT
engine unit testbench (Unit interfaces, "Engine issue ports", "SELECT
engine", "Fault event ports")."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly


class SelPort:
    """Drives ``cmd_valid``/``cmd_desc``/``cmd_tag``, ``job_begin``,
    ``abort_req``, ``kl_base``/``kl_shift`` and the idle update streams;
    records completions (cycle, status), issue handshakes (cycle), fault
    events (cycle, src, job, info) and the ``quiesced`` level per cycle.
    Inputs change after a falling edge; outputs are read once settled."""

    def __init__(self, dut, clocks):
        self.dut = dut
        self.clocks = clocks
        self.cpls = []
        self.issues = []
        self.faults = []
        self.quiesced = []
        self.pending = []  # (desc bytes, tag) to issue in order
        self.abort = 0
        self.job_pulse = 0
        self.busy_cycles = 0
        self._task = None

    def start(self, kl_base, kl_shift):
        d = self.dut
        d.cmd_valid.value = 0
        d.cmd_desc.value = 0
        d.cmd_tag.value = 0
        d.abort_req.value = 0
        d.job_begin.value = 0
        d.kl_base.value = kl_base
        d.kl_shift.value = kl_shift
        d.imp_tok_valid.value = 0
        d.imp_tok_pair.value = 0
        d.imp_tok_mask.value = 0
        d.imp_tok_data.value = 0
        d.imp_head_valid.value = 0
        d.imp_head_index.value = 0
        d.imp_head_data.value = 0
        d.imp_layer_done.value = 0
        self._task = cocotb.start_soon(self._run())

    def issue(self, desc, tag=0):
        self.pending.append((bytes(desc), tag))

    async def _run(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk)
            now = self.clocks.cycle
            d.abort_req.value = self.abort
            d.job_begin.value = self.job_pulse
            self.job_pulse = 0
            offer = self.pending[0] if self.pending and not self.abort else None
            d.cmd_valid.value = int(offer is not None)
            if offer is not None:
                d.cmd_desc.value = int.from_bytes(offer[0], "little")
                d.cmd_tag.value = offer[1]
            await ReadOnly()
            if self.clocks.in_reset:
                continue
            if offer is not None and int(d.cmd_ready.value):
                self.pending.pop(0)
                self.issues.append(now)
            if int(d.cpl_valid.value):
                self.cpls.append((now, int(d.cpl_status.value)))
            if int(d.flt_valid.value):
                self.faults.append((now, int(d.flt_src.value), int(d.flt_job.value),
                                    int(d.flt_info.value)))
            self.busy_cycles += int(d.busy.value)
            if int(d.quiesced.value):
                self.quiesced.append(now)
