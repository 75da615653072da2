"""Software abort during a long VEC command.

Job one loads the function table. Job two loads a 48 x 32 FP32 tensor and
runs a SOFTMAX over it (three passes per row), then writes the result back.
A monitor of the vector unit's scratchpad port sees the SOFTMAX's first
writes; software then sets CTRL.abort. Checks: the abort came while the
command ran (writes before it, the command not complete); no write of the
vector unit is granted later than 16 cycles after the abort; no write of
the aborted job lands in memory; the engines return to idle; ring 0 halts;
the fault record and IRQ_STATUS match the model; no completion record.
After RING_CTRL.restart, a job runs EXP and SOFTMAX on the table loaded
before the abort and CVT, and matches the model bit for bit: the abort
left the vector unit clean and the loaded regions loaded.
"""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from env.nh_vec_test import NhVecTest
from model import nh_desc as D
from model import nh_vec as V

SEED_VEC_ABORT = 0x7EAB
ROWS, COLS = 48, 32
GRACE = 16


def _int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return 0


class VecPortMonitor:
    """Cycles of granted vector-unit scratchpad writes and VECTOR completions."""

    def __init__(self, top, clk, clocks):
        self.top = top
        self.clk = clk
        self.clocks = clocks
        self.writes = []
        self.cpl = []
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()

    async def _run(self):
        top = self.top
        eng = D.ENG_VECTOR
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            granted = (_int(top.vec_req_valid) & _int(top.vec_req_ready)
                       & _int(top.vec_req_write))
            if granted:
                self.writes.append(self.clocks.cycle)
            if _int(top.eng_cpl_valid) >> eng & 1:
                self.cpl.append(self.clocks.cycle)


@pyuvm.test()
class TestVecAbort(NhVecTest):
    """CTRL.abort during a SOFTMAX, then clean vector jobs."""

    SEED = SEED_VEC_ABORT
    CYCLE_LIMIT = 400_000

    async def body(self):
        table, a, c = 0x0, 0x800, 0x800 + 4 * ROWS * COLS
        await self.run_job(1, self.table_load(1, table), "memory after the table load")
        job = 2
        x = self.fp32_values((ROWS, COLS))
        body = [self.load(job, x.tobytes(), a), D.fence(job),
                V.vec(job, "softmax", ROWS, COLS, a, 4 * COLS, c, 4 * COLS, scale=0.5)]
        store, mem = self.store(job, c, 4 * ROWS * COLS, fence=True)
        body.append(store)
        descs, rec = self.builder.job(job, body)
        dsts = [(mem, mem + 4 * ROWS * COLS), (rec, rec + D.REC_BYTES)]
        mon = VecPortMonitor(self.dut.u_top, self.dut.clk, self.env.clocks).start()
        self.model.abort_job(job, src=D.FLT_SW_ABORT)
        await self.submit(0, descs)
        for _ in range(100_000):
            if len(mon.writes) >= ROWS * COLS // (4 * self.cfg.vec_lanes) or mon.cpl:
                break
            await self.cycles(1)
        writes, cpls = len(mon.writes), len(mon.cpl)
        await self.regs.wr(D.REG_CTRL, 0x3)
        abort_cycle = self.cycle
        self.logger.info(f"abort at cycle {abort_cycle} after {writes} vector writes")
        self.sb.expect(writes > 0 and cpls == 0,
                       f"abort not during the SOFTMAX: {writes} writes, {cpls} completions")
        _, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the abort")
        await self.wait_status_idle()
        await self.wait_quiet()
        mon.stop()
        late = [cyc for cyc in mon.writes if cyc > abort_cycle + GRACE]
        self.sb.expect(not late, f"{len(late)} vector writes after the abort, first at "
                       f"{late[:1]}")
        self.check_no_write_after(abort_cycle, "abort during a VEC", dsts)
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       "the aborted job wrote its completion record")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, "irq_fault not raised by the abort")
        await self.check_fault_record("fault record after the abort")
        await self.check_ring_regs()
        self.check_memory("memory after the abort")

        await self.clear_faults()
        await self.restart_ring(0)
        self.model.run()
        job = 3
        x = self.fp32_values((4, COLS))
        body = [self.load(job, x.tobytes(), a), D.fence(job)]
        for i, op in enumerate(("exp", "softmax", "cvt")):
            body.append(V.vec(job, op, 4, COLS, a, 4 * COLS, c + i * 4 * 4 * COLS, 4 * COLS,
                              scale=1.0))
        body.append(self.store(job, c, 3 * 4 * 4 * COLS, fence=True)[0])
        await self.run_job(job, body, "memory after the restart")
