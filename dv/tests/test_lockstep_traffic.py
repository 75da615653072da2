"""Lockstep pair under legal traffic: no LOCKSTEP event, ever.

The shadow copy of the command processor runs the main copy's inputs two
cycles later and must reproduce its outputs bit for bit (command processor
page, "Lockstep pair"); a comparator that fires on legal traffic is a
defect. Random jobs of several engines run on both rings, with software
aborts, deadline expiries, DMA read errors (abort severity) and resets in
the middle of the traffic:

* each job of ring 0 holds a random INT8 MATMUL (operand loads on DMA
  channels 0..2 signalling a semaphore, NOPs taking its counts, the last
  signalling the semaphore the MATMUL waits on, the MATMUL with its drain
  through the vector unit, the result stored on channel 3 after the
  MATMUL's signal), a CVT VEC on a private region (its input load
  signalling the VEC's semaphore, its output stored after the VEC's
  signal), DMA copies on the four channels ordered by semaphores, and a
  FENCE; ring 1 gets short copy jobs beside it;
* the outcome of each round is drawn: complete, CTRL.abort, deadline
  expiry, an SLVERR on one copy's read, or both resets asserted; aborts and
  resets come at a random cycle while the job is active.

Checks: after every round FLT_STATUS bit 17 is clear and FLT_COUNT17 is 0
(also right before each reset); the comparator's fault port
(``flt_valid`` bit 7) never rises and ``fault_fatal`` never rises in the
whole test (probe sampled every core cycle). The rounds are checked
against the model as the abort tests do: records, memory image, ring
registers, the fault record of each abort (SW_ABORT, DEADLINE, DMA_RD),
no write of an aborted job after its ``irq_fault``, and the register reset
values after a reset (LS_INJ 0x80000000 among them); every MATMUL that
completes is also checked against onnxruntime. Every wait is bounded by
the cycle watchdog.
"""

import dataclasses

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest
from env.nh_copy_traffic import semaphore_copies
from env.nh_fault_event_monitor import NhFaultEventMonitor
from env.nh_lockstep_probe import FP_LOCKSTEP, NhLockstepProbe
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D
from model import nh_vec as V

CONFIGS = ("smallcell", "macrocell")
SEED_LOCKSTEP_TRAFFIC = 0x15E2
TIMEOUT_S = 2400

SRC = 17  # LOCKSTEP
OUTCOMES = ("complete", "sw_abort", "deadline", "dma_error", "reset")
ROUNDS = {"smallcell": 12, "macrocell": 6}
# Semaphores: MATMUL loads, MATMUL done, copy pairs (2, 3), CVT in, CVT done,
# MATMUL operands all loaded.
SEM_MM = (0, 1)
SEM_MM_READY = 9
SEM_COPY = (2, 3)
SEM_CVT_IN = 4
SEM_CVT_DONE = 5
CVT_COLS = 8
CVT_BYTES = 4 * CVT_COLS


@pyuvm.test()
class TestLockstepTraffic(NhBaseTest):
    """Random multi-engine jobs with aborts, deadlines and resets: the
    lockstep comparator stays silent."""

    SEED = SEED_LOCKSTEP_TRAFFIC
    CYCLE_LIMIT = 1_500_000
    INIT_LIMIT = 40_000
    CLOCK_RATIO = None
    REG_STALL = 0.1
    RING_SIZES = (64, 32)

    def mem_config(self):
        return NhMemConfig(rd_lat=(20, 90), wr_lat=(10, 50), r_stall=0.15, w_stall=0.15)

    def make_model(self):
        model = super().make_model()
        model.cfg = dataclasses.replace(model.cfg, vector_ops=V.VEC_OPS_BUILT)
        return model

    # ------------------------------------------------------------ checks
    async def check_no_lockstep(self, what):
        status = await self.regs.rd(D.REG_FLT_STATUS)
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * SRC)
        self.sb.expect(not status >> SRC & 1, f"{what}: FLT_STATUS bit 17 set ({status:#x})")
        self.sb.expect(count == 0, f"{what}: FLT_COUNT17 = {count}")
        evs = [e for e in self.flt.events if e["port"] == FP_LOCKSTEP]
        self.sb.expect(not evs, f"{what}: {len(evs)} LOCKSTEP events, first {evs[:1]}")
        self.sb.expect(not self.probe.rises("ls_event"),
                       f"{what}: the comparator's event port rose in cycles "
                       f"{self.probe.rises('ls_event')[:4]}")

    # ------------------------------------------------------------ jobs
    def ring0_job(self, job, deadline=0, srcs=None):
        """(descriptors, record, destination ranges, case) of one ring-0 job."""
        p = NhArrayCase.params("matmul", self.rng, self.cfg,
                               limits={"m": 3 * self.cfg.array_rows,
                                       "n": 3 * self.cfg.array_cols, "k": 40})
        case = NhArrayCase("matmul", self.rng, p)
        free = case.place(self.builder, 0, self.cfg.spad_bytes // 2)
        # The loads signal SEM_MM[0]; NOPs take one count each (CTRL issues in
        # order), the last one signals SEM_MM_READY, which the MATMUL waits
        # for; the MATMUL signals SEM_MM[1], which the result store waits for.
        chain = case.descriptors(job, sems=SEM_MM)
        loads = len(case.loads)
        body = chain[:loads]
        body += [D.nop(job, wait=SEM_MM[0]) for _ in range(loads - 1)]
        body += [D.nop(job, wait=SEM_MM[0], signal=SEM_MM_READY),
                 case.array_descriptor(job, wait=SEM_MM_READY, signal=SEM_MM[1]), chain[-1]]
        dsts = [(case.c_mem, case.c_mem + case.m_rows * case.out_width())]
        # CVT: FP32 to BF16 of one row on a private region.
        region = -(-free // 64) * 64
        cvt_in = self.rng.normal(size=CVT_COLS).astype("float32").tobytes()
        cvt_mem = self.builder.alloc(CVT_BYTES)
        dsts.append((cvt_mem, cvt_mem + CVT_BYTES))
        body += [
            D.dma(job, 0, "rd", self.builder.put(cvt_in), region, CVT_BYTES,
                  signal=SEM_CVT_IN),
            V.vec(job, "cvt", 1, CVT_COLS, region, CVT_BYTES, region + 64, CVT_BYTES,
                  out_fmt="bf16", wait=SEM_CVT_IN, signal=SEM_CVT_DONE),
            D.dma(job, 1, "wr", cvt_mem, region + 64, 2 * CVT_COLS, wait=SEM_CVT_DONE),
        ]
        beat = self.cfg.beat_bytes
        block = 16 * beat
        lo = self.cfg.spad_bytes // 2
        blocks = int(self.rng.integers(4, min(12, (self.cfg.spad_bytes - lo) // block) + 1))
        body += semaphore_copies(self, job, blocks, block, lo, self.cfg.spad_bytes,
                                 sems=SEM_COPY, max_len=int(self.rng.integers(0, 8)),
                                 dsts=dsts, srcs=srcs)
        if self.rng.integers(0, 2):
            body.append(D.fence(job))
        descs, rec = self.builder.job(job, body, deadline=deadline)
        dsts.append((rec, rec + D.REC_BYTES))
        return descs, rec, dsts, case

    async def wait_job_active(self, job):
        self.env.watchdog.waiting_for = f"job {job:#x} to be active"
        while True:
            status = await self.regs.rd(D.REG_STATUS)
            if status >> 16 & 1 and status >> 8 & 0xFF == job:
                return
            await self.cycles(16)

    # ------------------------------------------------------------ body
    async def body(self):
        self.flt = NhFaultEventMonitor(self.dut, self.env.clocks)
        self.flt.start()
        self.probe = NhLockstepProbe(self.dut, self.env.clocks)
        self.probe.start()
        rounds = ROUNDS[self.cfg.name]
        plan = list(OUTCOMES) * (rounds // len(OUTCOMES))
        plan += list(self.rng.choice(OUTCOMES, size=rounds - len(plan)))
        self.rng.shuffle(plan)
        plan = [str(o) for o in plan]
        self.logger.info(f"outcomes: {plan}")
        job = 0x40
        side = 0xA0
        for rnd, outcome in enumerate(plan):
            what = f"round {rnd} ({outcome}, job {job:#x})"
            await self.one_round(what, job, side, str(outcome))
            await self.check_no_lockstep(what)
            job += 1
            side += 1
        self.sb.expect(not self.probe.rises("fault_fatal"), "fault_fatal rose")
        await self.check_no_lockstep("end of the test")
        self.logger.info(f"{len(self.flt.events)} fault events in all, none of LOCKSTEP")

    async def one_round(self, what, job, side, outcome):
        srcs = []
        deadline = int(self.rng.integers(300, 900)) if outcome == "deadline" else 0
        descs, rec, dsts, case = self.ring0_job(job, deadline, srcs)
        if outcome == "sw_abort":
            self.model.abort_job(job, src=D.FLT_SW_ABORT)
        elif outcome == "deadline":
            self.model.abort_job(job)
        elif outcome == "dma_error":
            beat = self.cfg.beat_bytes
            bad = srcs[int(self.rng.integers(0, len(srcs)))] + beat
            self.inject_axi_error(bad, bad + 1, "slverr", "read")
        side_rec = None
        if outcome != "reset" and self.rng.integers(0, 2):
            side_descs, side_rec, _ = self.copy_job(side, 2 * self.cfg.beat_bytes, ring=1)
        self.env.irq.clear()
        start = self.cycle
        await self.submit(0, descs)
        if side_rec is not None:
            await self.submit(1, side_descs)
        if outcome in ("sw_abort", "reset"):
            await self.wait_job_active(job)
            await self.cycles(int(self.rng.integers(0, 200)))
            if outcome == "sw_abort":
                await self.regs.wr(D.REG_CTRL, 0x3)
            else:
                await self.reset_round(what)
                return
        cons, state = await self.wait_ring(0)
        if side_rec is not None:
            await self.wait_ring(1)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        if side_rec is not None:
            self.check_record(side_rec, side, D.ST_OK)
        await self.check_fault_record(f"{what}: fault record")
        await self.check_ring_regs()
        self.check_memory(f"{what}: memory")
        if outcome == "complete":
            self.check_record(rec, job, D.ST_OK)
            self.check_case_onnx(job, case)
            self.sb.expect(not self.env.irq.rises("irq_fault"), f"{what}: irq_fault rose")
            return
        self.sb.expect(state == D.RING_ST_HALTED, f"{what}: ring 0 state {state}")
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote its completion record")
        rises = self.env.irq.rises("irq_fault")
        self.sb.expect(bool(rises), f"{what}: irq_fault did not rise")
        if rises:
            self.check_no_write_after(rises[0], what, dsts)
        self.logger.info(f"{what}: aborted {rises[0] - start if rises else None} cycles after "
                         "the submission")
        self.mem_cfg.errors.clear()
        self.model.clear_axi_errors()
        await self.check_no_lockstep(f"{what}: before the restart")
        await self.clear_faults()
        await self.restart_ring(0)

    async def reset_round(self, what):
        await self.check_no_lockstep(f"{what}: right before the reset")
        self.logger.info(f"{what}: reset at cycle {self.cycle}, {self.mem.outstanding()} "
                         "bursts open")
        await self.env.clocks.reset(core_cycles=int(self.rng.integers(3, 20)))
        self.resync_model()
        self.model.cfg = dataclasses.replace(self.model.cfg, vector_ops=V.VEC_OPS_BUILT)
        await self.wait_init()
        for off, name in ((D.REG_FLT_STATUS, "FLT_STATUS"), (D.REG_FLT_SEV1, "FLT_SEV1"),
                          (D.REG_LS_INJ, "LS_INJ"), (D.REG_IRQ_STATUS, "IRQ_STATUS"),
                          (D.REG_FLT_FIRST_SRC, "FLT_FIRST_SRC")):
            got = await self.regs.rd(off)
            exp = self.model.reg_read(off)
            self.sb.expect(got == exp, f"{what}: {name} after the reset {got:#x}, model {exp:#x}")
        self.sb.expect(int(self.dut.fault_fatal.value) == 0, f"{what}: fault_fatal after reset")
        await self.reg_wr(D.REG_IRQ_MASK, 0x3)
        await self.program_rings()
        await self.reg_wr(D.REG_CTRL, 0x1)
