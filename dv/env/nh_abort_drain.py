"""Base class of the tests that abort a MATMUL in the middle of a tile's drain
under drain back-pressure (the INT8, INT4-weight and FP8-output variants)."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from env.nh_array_case import NhArrayCase
from env.nh_array_test import NhArrayTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

ROUNDS = 6
# SPAD_PRIO: DMA 3, OPA 3, OPB 3, VEC 0, SEL 1 (client c at bits 2c+1:2c).
SPAD_PRIO_DMA_FIRST = 3 | 3 << 2 | 3 << 4 | 0 << 6 | 1 << 8


def _int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return 0


class NhAbortDrainTest(NhArrayTest):
    """CTRL.abort during a multi-row drain, then a clean MATMUL; ``IN_FMT``
    names the input format of both MATMULs ("int8", or "int4" for INT4
    weights, whose tiles drain in two halves)."""

    IN_FMT = "int8"
    ROUNDS = ROUNDS
    CYCLE_LIMIT = 400_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(2, 16), wr_lat=(2, 16), r_stall=0.05, w_stall=0.05)

    def shape(self):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        return dict(m=8 * rows, n=2 * cols, k=8, a_kmajor=False, b_kmajor=False,
                    out_fmt="int32", in_fmt=self.IN_FMT)

    def abort_case(self):
        """The MATMUL that is aborted (a variant may return another case
        class with the same placement and descriptor methods)."""
        p = NhArrayCase.params("matmul", self.rng, self.cfg, **self.shape())
        return NhArrayCase("matmul", self.rng, p)

    async def body(self):
        await self.reg_wr(D.REG_SPAD_PRIO, SPAD_PRIO_DMA_FIRST)
        job = 0x21
        mid_tile = 0
        for rnd in range(self.ROUNDS):
            job, hit = await self.aborted_run(rnd, job)
            mid_tile += hit
            job = await self.clean_run(job)
        self.logger.info(f"abort between two vectors of one tile in {mid_tile} of {self.ROUNDS} "
                         "rounds")
        self.sb.expect(mid_tile > 0, "no abort reached the vector unit inside a tile's drain: "
                       "the stimulus did not cover the case")

    # ------------------------------------------------------------ monitor
    async def watch_drain(self, state):
        """Sample the drain interface: ``in_tile`` is True between an accepted
        vector that is not its tile's last and the tile's last vector. At the
        first cycle of the abort request, note it and the cycle."""
        top = self.dut.u_top
        in_tile = False
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            abort = _int(top.abort_req)
            if abort and state.get("abort_cycle") is None:
                state["abort_cycle"] = self.cycle
                state["in_tile"] = in_tile
            if _int(top.dr_valid) and _int(top.dr_ready):
                in_tile = not _int(top.dr_last)
                state["vectors"] = state.get("vectors", 0) + 1

    def contention(self, job, spad_lo, spad_hi):
        """DMA reads into [spad_lo, spad_hi) on channels 0..2, to run beside
        the MATMUL (no hazard with it: another scratchpad region)."""
        beat = self.cfg.beat_bytes
        nbytes = min(32 * beat, (spad_hi - spad_lo) // 3 // beat * beat)
        body = []
        for i in range(6):
            src = self.builder.put(self.fill_random(nbytes))
            spad = spad_lo + (i % 3) * nbytes
            body.append(D.dma(job, i % 3, "rd", src, spad, nbytes, max_len=3))
        return body

    # ------------------------------------------------------------ one abort
    async def aborted_run(self, rnd, job):
        case = self.abort_case()
        p = case.p
        free = case.place(self.builder, 0, self.cfg.spad_bytes)
        spad_lo = (free + 63) // 64 * 64
        loads = case.descriptors(job)[:len(case.loads)]
        d_load, r_load = self.builder.job(job, loads)
        await self.submit(0, d_load)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_record(r_load, job, D.ST_OK)

        job += 1
        what = f"round {rnd} (job {job:#x})"
        work = case.descriptors(job)[len(case.loads):]
        body = self.contention(job, spad_lo, self.cfg.spad_bytes) + work
        d_work, r_work = self.builder.job(job, body)
        self.model.abort_job(job, src=D.FLT_SW_ABORT)
        self.env.irq.clear()
        mon = self.start_monitor()
        state = {}
        task = cocotb.start_soon(self.watch_drain(state))
        submitted = self.cycle
        await self.submit(0, d_work)
        # Abort at a random point after the first k-step.
        for _ in range(20000):
            if mon.commands and mon.commands[0].first_k is not None:
                break
            await self.cycles(1)
        self.sb.expect(bool(mon.commands) and mon.commands[0].first_k is not None,
                       f"{what}: the MATMUL never started")
        tiles = self.expected_tiles(case)
        await self.cycles(int(self.rng.integers(16, tiles * (p["k"] + 4))))
        await self.regs.wr(D.REG_CTRL, 0x3)
        abort_point = self.cycle

        _, state_r = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        task.cancel()
        mon.stop()
        self.model.run()
        hit = bool(state.get("in_tile"))
        self.logger.info(f"{what}: abort written at cycle {abort_point}, reached the vector "
                         f"unit at {state.get('abort_cycle')}, inside a tile: {hit}; "
                         f"{state.get('vectors', 0)} drained vectors before it")
        self.sb.expect(state_r == D.RING_ST_HALTED, f"{what}: ring 0 state {state_r}")
        await self.check_ring_regs((0, ))
        self.sb.expect(self.mem.read_bytes(r_work, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote its completion record")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, f"{what}: irq_fault low")
        await self.check_fault_record(f"{what}: fault record")
        limit = (state.get("abort_cycle") or abort_point) + self.ABORT_GRACE
        late = [(c, w) for c, w in mon.vec_writes if c > limit]
        self.sb.expect(not late, f"{what}: {len(late)} vector-unit scratchpad writes after "
                       f"cycle {limit}, first {late[:2]}")
        c_range = (case.c_mem, case.c_mem + case.m_rows * case.out_width())
        self.check_no_write_after(abort_point, what, [c_range, (r_work, r_work + D.REC_BYTES)])
        self.check_memory(f"{what}: memory")
        self.sb.expect(submitted < abort_point, f"{what}: abort before the job")
        await self.clear_faults()
        await self.restart_ring(0)
        self.env.irq.clear()
        return job + 1, int(hit)

    # ------------------------------------------------------------ clean run
    async def clean_run(self, job):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        p = NhArrayCase.params("matmul", self.rng, self.cfg, m=3 * rows + 1, n=cols, k=24,
                               out_fmt="int8", in_fmt=self.IN_FMT)
        checked = await self.run_array_cases([NhArrayCase("matmul", self.rng, p)],
                                             first_job=job)
        self.logger.info(f"clean job {job:#x} after the abort, {checked} INT32 results checked")
        return job + 1
