"""Base class of the tests that abort a floating-point MATMUL while it
drains (the BF16 and the FP8 variants).

A job runs the subclass's MATMUL (``aborted_case``) and writes the result
back; a drain counter counts the drain vectors accepted by the vector unit,
and once a quarter of them have been taken, with the command not complete,
software sets CTRL.abort. Checks: the abort came during the command (drain
vectors taken before it, the MATMUL not completed, not every vector
drained); no write of the aborted job lands after it (its output DMA and
record slot); the engines return to idle; ring 0 halts; irq_fault is
raised; the fault record and ring registers match the model (SW_ABORT, the
job's id); no completion record; the memory image matches the model where
it is determined. After RING_CTRL.restart the subclass's clean commands
(``clean_cases``) complete and match the model bit for bit and float64
NumPy and onnxruntime within the bound.
"""

from env.nh_drain_counter import NhDrainCounter
from env.nh_fp_test import NhFpTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D


class NhFpAbortDrainTest(NhFpTest):
    """CTRL.abort during a floating-point MATMUL's drain, then clean jobs.
    Subclasses set ``JOB`` (the aborted job's id; the clean jobs follow it),
    ``ABORT_SPAN`` and ``ABORT_WHAT`` (the words of the failure messages)
    and define ``aborted_case`` and ``clean_cases``."""

    CYCLE_LIMIT = 400_000
    JOB = 0x21
    ABORT_SPAN = "the drain"
    ABORT_WHAT = "abort during a drain"

    def mem_config(self):
        return NhMemConfig(wr_lat=(20, 60), w_stall=0.3, stall_len=8)

    def aborted_case(self):
        """(case, params) of the MATMUL to abort."""
        raise NotImplementedError

    def clean_cases(self):
        """The cases run after the restart."""
        raise NotImplementedError

    async def body(self):
        job = self.JOB
        case, p = self.aborted_case()
        case.place(self.builder, 0, self.cfg.spad_bytes)
        descs, rec = self.builder.job(job, case.descriptors(job))
        dsts = [(case.c_mem, case.c_mem + case.m_rows * case.out_width()),
                (rec, rec + D.REC_BYTES)]
        vectors = (-(-case.m_rows // self.cfg.array_rows) * -(-p["n"] // self.cfg.array_cols)
                   * self.cfg.array_rows * self.cfg.array_cols // self.cfg.vec_lanes)
        mon = NhDrainCounter(self.dut.u_top, self.dut.clk).start()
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
                       f"abort not during {self.ABORT_SPAN}: {drained} vectors, {completed} "
                       "completions")
        _, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the abort")
        await self.wait_status_idle()
        await self.wait_quiet()
        mon.stop()
        self.sb.expect(mon.drained < vectors, "the whole command drained: the abort came late")
        self.check_no_write_after(abort_cycle, self.ABORT_WHAT, dsts)
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       "the aborted job wrote its completion record")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, "irq_fault not raised by the abort")
        await self.check_fault_record("fault record after the abort")
        await self.check_ring_regs()
        self.check_memory("memory after the abort")

        await self.clear_faults()
        await self.restart_ring(0)
        self.model.run()
        await self.run_fp_cases(self.clean_cases(), first_job=job + 1, no_fault=False)
