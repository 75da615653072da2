"""Software abort during a long job.

A ring-0 job keeps reads and writes in flight on all four channels (short
bursts, long memory latency, W stalled); a ring-1 job waits behind it. Once
writes are under way and an accepted AW still owes W beats, software sets
CTRL.abort. Checks: no write of the aborted job
lands after the abort (every W beat into its destinations or its record
slot after the abort point has WSTRB zero; the ring-1 job's own writes,
which rightly follow the abort, are not counted), every
outstanding burst is answered and drained, the engines return to idle,
ring 0 halts with RING_CONS = RING_PROD, the fault record and IRQ_STATUS
match the model (SW_ABORT, the job's id), no completion record is written,
the ring-1 job then runs, and after RING_CTRL.restart a new ring-0 job
completes normally.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_ABORT = 0xAB07


@pyuvm.test()
class TestAbortSw(NhBaseTest):
    """CTRL.abort with reads and writes outstanding."""

    SEED = SEED_ABORT
    CYCLE_LIMIT = 200_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        # W stalls long and often, so that W beats are still owed for
        # accepted AWs when the abort comes.
        return NhMemConfig(rd_lat=(40, 100), wr_lat=(20, 60), r_stall=0.1, w_stall=0.5,
                           stall_len=12)

    async def body(self):
        job = 0x11
        dsts = []
        body = self.long_body(job, blocks=8, block_bytes=64 * self.cfg.beat_bytes, dsts=dsts)
        descs, rec = self.builder.job(job, body)
        dsts.append((rec, rec + D.REC_BYTES))
        self.model.abort_job(job, src=D.FLT_SW_ABORT)
        await self.submit(0, descs)
        other_descs, other_rec, _ = self.copy_job(0x12, 4 * self.cfg.beat_bytes, ring=1)
        await self.submit(1, other_descs)
        # Abort once writes are under way and reads are outstanding.
        def w_owed():
            return any(len(b["w"]) < b["beats"] for b in self.mem.wr_log)

        for _ in range(8000):
            if len(self.mem.wr_log) >= 3 and self.mem.outstanding() > 0 and w_owed():
                break
            await self.cycles(2)
        self.sb.expect(w_owed(), "no W beats owed at the abort point")
        self.sb.expect(len(self.mem.wr_log) >= 3, "the long job never started writing")
        reads_open = sum(1 for b in self.mem.rd_log if b["last_r"] is None)
        await self.regs.wr(D.REG_CTRL, 0x3)
        abort_cycle = self.cycle
        self.logger.info(f"abort at cycle {abort_cycle}, {reads_open} read bursts open")

        cons, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"ring 0 state {state} after the abort")
        await self.wait_status_idle()
        await self.wait_ring(1)
        await self.wait_quiet()
        self.model.run()
        # The abort must come in the middle of the job's writes, or the check
        # below would have nothing to catch.
        dst_bursts = [b for b in self.mem.wr_log
                      if any(lo <= b["addr"] < hi for lo, hi in dsts[:-1])]
        before = sum(1 for b in dst_bursts if b["aw_cycle"] <= abort_cycle)
        blocks = len(dsts) - 1
        self.logger.info(f"{before} write bursts of the aborted job before the abort, "
                         f"{blocks} blocks to write")
        self.sb.expect(0 < before, "the aborted job wrote nothing before the abort")
        covered = {lo for lo, hi in dsts[:-1] for b in dst_bursts
                   if b["aw_cycle"] <= abort_cycle and lo <= b["addr"] < hi}
        self.sb.expect(len(covered) < blocks, "every block of the aborted job had started its "
                       "write before the abort: nothing was left to stop")
        # The ring-1 job runs after the abort and writes: only the aborted
        # job's destinations and record slot count.
        self.check_no_write_after(abort_cycle, "software abort", dsts)
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       "the aborted job wrote its completion record")
        self.sb.expect(self.mem.outstanding() == 0, "bursts left without a response")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, "irq_fault not raised by the abort")
        await self.check_fault_record("fault record after the abort")
        await self.check_ring_regs()
        self.check_record(other_rec, 0x12, D.ST_OK)
        self.check_memory("memory after the abort")

        # Restart ring 0 and run a clean job.
        await self.clear_faults()
        await self.restart_ring(0)
        descs, rec3, _ = self.copy_job(0x13, 8 * self.cfg.beat_bytes)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec3, 0x13, D.ST_OK)
        self.check_memory("memory after the restart")
        await self.check_ring_regs()
