"""Software abort while an FP8 MATMUL runs, then clean FP8 commands.

The operand sequencer emits each FP8 k-step as the two byte steps of the
widened BF16 element (operand sequencer page, "FP8"), so an abort can come
between the two beats of a k-step. A job loads E4M3 operands, runs an FP8
MATMUL of 32 x 32 x 32 (64 tiles of the smallcell, FP32 output) and writes
the result back; a monitor counts the drain vectors accepted by the vector
unit, and once a quarter of them have been taken, with the command not
complete (later tiles are still being emitted then), software sets
CTRL.abort. Checks, as for the BF16 abort test: the abort came during the
command (drain vectors taken, the MATMUL not completed, not every vector
drained); no write of the aborted job lands after it (its output DMA and
record slot); the engines return to idle; ring 0 halts; the fault record
and ring registers match the model (SW_ABORT, the job's id); no completion
record; the memory image matches the model where it is determined. After
RING_CTRL.restart an E5M2 MATMUL, an E4M3 CONV and an E5M2 DWCONV complete
and match the model bit for bit and float64 NumPy and onnxruntime within
the bound, so no beat state or partial sum of the aborted command survives
into them.
"""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from env.nh_fp8_array_case import NhFp8ArrayCase
from env.nh_fp_test import NhFpTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

SEED_FP8_ABORT = 0xF8AB


def _int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return 0


class DrainCounter:
    """Counts accepted drain vectors and ARRAY completions. Drives nothing."""

    def __init__(self, top, clk):
        self.top = top
        self.clk = clk
        self.drained = 0
        self.array_cpl = 0
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            if _int(self.top.dr_valid) and _int(self.top.dr_ready):
                self.drained += 1
            if _int(self.top.array_cpl_valid):
                self.array_cpl += 1


@pyuvm.test()
class TestFp8AbortDrain(NhFpTest):
    """CTRL.abort during an FP8 MATMUL, then clean FP8 jobs."""

    SEED = SEED_FP8_ABORT
    CYCLE_LIMIT = 400_000

    def mem_config(self):
        return NhMemConfig(wr_lat=(20, 60), w_stall=0.3, stall_len=8)

    async def body(self):
        job = 0x31
        p = NhFp8ArrayCase.fp8_params("matmul", self.rng, self.cfg, "e4m3", m=32, n=32, k=32,
                                      out_fmt="fp32", clip=None)
        case = NhFp8ArrayCase("matmul", self.rng, p)
        case.place(self.builder, 0, self.cfg.spad_bytes)
        descs, rec = self.builder.job(job, case.descriptors(job))
        dsts = [(case.c_mem, case.c_mem + case.m_rows * case.out_width()),
                (rec, rec + D.REC_BYTES)]
        vectors = (-(-case.m_rows // self.cfg.array_rows) * -(-p["n"] // self.cfg.array_cols)
                   * self.cfg.array_rows * self.cfg.array_cols // self.cfg.vec_lanes)
        mon = DrainCounter(self.dut.u_top, self.dut.clk).start()
        self.model.abort_job(job, src=D.FLT_SW_ABORT)
        await self.submit(0, descs)
        for _ in range(200_000):
            if mon.drained >= vectors // 4 or mon.array_cpl:
                break
            await self.cycles(1)
        drained, completed = mon.drained, mon.array_cpl
        await self.regs.wr(D.REG_CTRL, 0x3)
        abort_cycle = self.cycle
        self.logger.info(f"abort at cycle {abort_cycle} after {drained} of {vectors} drain "
                         "vectors")
        self.sb.expect(drained > 0 and completed == 0,
                       f"abort not during the command: {drained} vectors, {completed} "
                       "completions")
        _, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the abort")
        await self.wait_status_idle()
        await self.wait_quiet()
        mon.stop()
        self.sb.expect(mon.drained < vectors, "the whole command drained: the abort came late")
        self.check_no_write_after(abort_cycle, "abort during an FP8 MATMUL", dsts)
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       "the aborted job wrote its completion record")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, "irq_fault not raised by the abort")
        await self.check_fault_record("fault record after the abort")
        await self.check_ring_regs()
        self.check_memory("memory after the abort")

        await self.clear_faults()
        await self.restart_ring(0)
        self.model.run()
        cases = []
        for kind, fmt in (("matmul", "e5m2"), ("conv", "e4m3"), ("dwconv", "e5m2")):
            q = NhFp8ArrayCase.fp8_params(kind, self.rng, self.cfg, fmt, out_fmt="fp32",
                                          clip=None, specials=1)
            cases.append(NhFp8ArrayCase(kind, self.rng, q))
        await self.run_fp_cases(cases, first_job=0x32, no_fault=False)
