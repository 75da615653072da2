"""Software abort during a long ATT_IMP and during an ATT_P1 over long rows
(the vector unit's attention sub-operations), against the model.

Job one loads the exp and recip regions of the function table. Then, twice:

* ATT_IMP over MAX_HEADS rows of 768 positions (A stride 0: every row
  reads the same scores) with ATT_KLIST (768 tokens below MAX_TOKENS, in
  runs of consecutive tokens, so that the updates go out as pairs) after an
  IMP_CLEAR; software sets CTRL.abort once the token stream has carried
  some beats;
* ATT_P1 with ATT_INIT over MAX_HEADS rows of 768 positions (A stride 0);
  software sets CTRL.abort once the operation has read a part of its first
  row.

Checks for each: the abort came while the operation ran (its first beats
or reads seen, no VECTOR completion); no write of the vector unit on its
scratchpad port and no token-stream beat is accepted later than 16 cycles
after the abort (nothing lands after it); no write of the aborted job
lands in memory; the engines go idle (STATUS) and ring 0 halts with its
consumer index as the model gives it; the fault record is the model's
(SW_ABORT with the job's id); no completion record. After
RING_CTRL.restart a job runs ATT_P1, ATT_P2 and ATT_IMP after an IMP_CLEAR
on the table loaded before the aborts and matches the model bit for bit
(state, P buffer and token table).

The token stream is watched at ``imp_tok_valid`` and ``imp_tok_ready`` of
``nh_npu_top`` (the interface page's names of the importance update
stream); the test fails if the top level has no such signals.
"""

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from env.nh_att_ext_test import NhAttExtTest, f32_bits
from model import nh_desc as D
from model import nh_vec_att as VA

CONFIGS = ("smallcell",)
SEED_VEC_ATT_ABORT = 0x7EAA
GRACE = 16
LONG = 768
A_ADDR = 0x0000  # LONG INT32 scores (one row, read by every row: A stride 0)
LIST_ADDR = 0x1000  # ATT_IMP keep list, LONG u16 tokens
STATE_ADDR = 0x1800
P_ADDR = 0x1880


def _int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return 0


class AttPortMonitor:
    """Cycles of granted vector-unit scratchpad reads and writes, token
    stream beats and VECTOR completions."""

    def __init__(self, top, clk, clocks):
        self.top = top
        self.clk = clk
        self.clocks = clocks
        self.reads = []
        self.writes = []
        self.beats = []
        self.cpl = []
        self.tok_valid = getattr(top, "imp_tok_valid", None)
        self.tok_ready = getattr(top, "imp_tok_ready", None)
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
            cyc = self.clocks.cycle
            grant = _int(top.vec_req_valid) & _int(top.vec_req_ready)
            if grant & _int(top.vec_req_write):
                self.writes.append(cyc)
            if grant & ~_int(top.vec_req_write):
                self.reads.append(cyc)
            if self.tok_valid is not None and _int(self.tok_valid) & _int(self.tok_ready):
                self.beats.append(cyc)
            if _int(top.eng_cpl_valid) >> eng & 1:
                self.cpl.append(self.clocks.cycle)


@pyuvm.test()
class TestVecAttAbort(NhAttExtTest):
    """CTRL.abort during a long ATT_IMP and a long ATT_P1, then a clean job."""

    SEED = SEED_VEC_ATT_ABORT
    CYCLE_LIMIT = 600_000

    def build_phase(self):
        super().build_phase()
        if self.table_sp < P_ADDR + 8 * self.cfg.max_heads * 4:
            raise ValueError("the test's scratchpad regions overlap the table image")

    def scores(self, rows, cols):
        return self.rng.integers(-12000, 12000, (rows, cols)).astype("<i4")

    async def aborted(self, job, name, body, started, dsts):
        """Run one job, abort it once ``started(monitor)`` holds, check;
        ``dsts`` the (lo, hi) memory ranges the job writes."""
        mon = AttPortMonitor(self.dut.u_top, self.dut.clk, self.env.clocks).start()
        descs, rec = self.builder.job(job, body)
        self.model.abort_job(job, src=D.FLT_SW_ABORT)
        await self.submit(0, descs)
        for _ in range(200_000):
            if started(mon) or mon.cpl:
                break
            await self.cycles(1)
        seen = (len(mon.reads), len(mon.writes), len(mon.beats), len(mon.cpl))
        await self.regs.wr(D.REG_CTRL, 0x3)
        abort_cycle = self.cycle
        self.logger.info(f"{name}: abort at cycle {abort_cycle} after (reads, writes, beats, "
                         f"completions) {seen}")
        self.sb.expect(started(mon) and not mon.cpl,
                       f"{name}: the abort did not come during the operation {seen}")
        _, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"{name}: ring 0 state {state} after the abort")
        await self.wait_status_idle()
        await self.wait_quiet()
        mon.stop()
        late_w = [c for c in mon.writes if c > abort_cycle + GRACE]
        late_b = [c for c in mon.beats if c > abort_cycle + GRACE]
        self.sb.expect(not late_w, f"{name}: {len(late_w)} vector-unit writes after the abort, "
                       f"first at {late_w[:1]}")
        self.sb.expect(not late_b, f"{name}: {len(late_b)} token-stream beats after the abort, "
                       f"first at {late_b[:1]}")
        self.check_no_write_after(abort_cycle, name, dsts + [(rec, rec + D.REC_BYTES)])
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{name}: the aborted job wrote its completion record")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, f"{name}: irq_fault not raised")
        await self.check_fault_record(f"{name}: fault record after the abort")
        await self.check_ring_regs()
        self.check_memory(f"{name}: memory after the abort")
        await self.clear_faults()
        self.env.irq.clear()
        await self.restart_ring(0)
        self.model.run()

    async def body(self):
        rng, cfg = self.rng, self.cfg
        rows = cfg.max_heads
        scale = f32_bits(1.0 / 2500.0)
        job = 0x61
        rec, state = await self.run_job(job, self.table_descs(job))
        self.sb.expect(state != D.RING_ST_HALTED, "the table load halted ring 0")
        self.check_all("memory after the table load")
        mon_probe = AttPortMonitor(self.dut.u_top, self.dut.clk, self.env.clocks)
        self.sb.expect(mon_probe.tok_valid is not None and mon_probe.tok_ready is not None,
                       "nh_npu_top has no imp_tok_valid/imp_tok_ready: the token stream "
                       "cannot be watched")

        # ATT_IMP over long rows: the state from a stored (m, l) per row.
        job = 0x62
        si = self.scores(1, LONG)
        st = np.zeros((rows, 2), dtype="<u4")
        st[:, 0] = f32_bits(float(si.max()) / 2500.0)
        st[:, 1] = f32_bits(64.0)
        tokens = [t % cfg.max_tokens for t in range(LONG)]
        lst = np.asarray(tokens, dtype="<u2").tobytes()
        body = [self.bytes_in(job, 0, si.tobytes(), A_ADDR),
                self.bytes_in(job, 1, lst, LIST_ADDR),
                self.bytes_in(job, 2, st.tobytes(), STATE_ADDR),
                D.imp_clear(job, cfg.max_tokens, rows, fence=True),
                VA.att_vec(job, "att_imp", rows, LONG, a=A_ADDR, a_stride=0, p=STATE_ADDR,
                           scale=scale, row_mask=0xFFFF, b=LIST_ADDR, klist=True, fence=True),
                D.imp_store(job, self.img_addr, fence=True)]
        img_desc, img_mem = self.image_out(job, 1, fence=True)
        body.append(img_desc)
        await self.aborted(job, "abort during ATT_IMP", body, lambda m: len(m.beats) >= 16,
                           [(img_mem, img_mem + self.image_bytes)])

        # ATT_P1 over long rows.
        job = 0x63
        si = self.scores(1, LONG)
        body = [self.bytes_in(job, 0, si.tobytes(), A_ADDR),
                self.bytes_in(job, 1, bytes(self.fill_random(8 * rows)), STATE_ADDR),
                D.fence(job),
                VA.att_vec(job, "att_p1", rows, LONG, a=A_ADDR, a_stride=0, p=STATE_ADDR,
                           scale=scale, row_mask=0xFFFF, init=True, fence=True)]
        out, out_mem = self.spad_out(job, 1, STATE_ADDR, 8 * rows, fence=True)
        body.append(out)
        # A few cycles of score reads: the first row has LONG / 2 words.
        await self.aborted(job, "abort during ATT_P1", body, lambda m: len(m.reads) >= 8,
                           [(out_mem, out_mem + 8 * rows)])

        # A clean job on the table loaded before the aborts.
        job = 0x64
        cols = 20
        si = self.scores(rows, 32)
        keep = sorted(rng.choice(cfg.max_tokens, cols, replace=False).tolist())
        body = [self.bytes_in(job, 0, si.tobytes(), A_ADDR),
                self.bytes_in(job, 1, D.keep_slot(keep), self.slot_addr(2)),
                self.bytes_in(job, 2, bytes(self.fill_random(32 * rows)), P_ADDR),
                D.imp_clear(job, cfg.max_tokens, rows, fence=True),
                VA.att_vec(job, "att_p1", rows, cols, a=A_ADDR, a_stride=128, p=STATE_ADDR,
                           scale=scale, row_mask=0xFFFF, init=True, fence=True),
                VA.att_vec(job, "att_p2", rows, cols, a=A_ADDR, a_stride=128, p=STATE_ADDR,
                           scale=scale, row_mask=0xFFFF, c=P_ADDR, c_stride=32, fence=True),
                VA.att_vec(job, "att_imp", rows, cols, a=A_ADDR, a_stride=128, p=STATE_ADDR,
                           scale=scale, row_mask=0xFFFF, b=self.slot_addr(2) + D.KL_HDR_BYTES,
                           klist=True, fence=True),
                D.imp_store(job, self.img_addr, fence=True)]
        img_desc, img_mem = self.image_out(job, 1, fence=True)
        body += [img_desc, self.spad_out(job, 2, STATE_ADDR, 8 * rows, fence=True)[0],
                 self.spad_out(job, 3, P_ADDR, 32 * rows, fence=True)[0]]
        rec, state = await self.run_job(job, body)
        self.model.run()
        self.sb.expect(state != D.RING_ST_HALTED, "the clean job halted ring 0")
        exp = next((x.status for x in self.model.records if x.addr == rec), None)
        self.sb.expect(exp == D.ST_OK, f"clean job: model status {exp}, expected OK")
        self.check_all("memory after the clean job")
        tok = self.token_table(np.frombuffer(self.mem.read_bytes(img_mem, self.image_bytes),
                                             np.uint8))
        mod = self.token_table(np.frombuffer(self.model.read(img_mem, self.image_bytes),
                                             np.uint8))
        self.sb.expect(np.array_equal(tok, mod), "clean job: token table differs from the model")
        self.sb.expect(bool(mod[keep].any()), "clean job: the model's token updates are missing")
