"""Base class of the top-level tests."""

import os

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from env.nh_dut_config import NhDutConfig
from env.nh_env import NhEnv
from env.nh_job_builder import NhJobBuilder
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

RING_ST_NAMES = {D.RING_ST_IDLE: "idle", D.RING_ST_RUNNING: "running",
                 D.RING_ST_HALTED: "halted"}


def ring_reg(ring, off):
    return D.REG_RING0 + ring * D.REG_RING_STRIDE + off


def with_sev(word, src, sev):
    """A FLT_SEV0 value ``word`` with fault source ``src``'s two-bit
    severity field set to ``sev``."""
    return (word & ~(0x3 << (2 * src))) | (sev << (2 * src))


class NhBaseTest(pyuvm.uvm_test):
    """Builds the environment, brings the DUT out of reset (random initial
    state, assertions on), programs the rings and runs ``body``.

    A test sets ``SEED`` (its named fixed seed), ``CYCLE_LIMIT`` (the
    watchdog), and may override ``mem_config``, ``CLOCK_RATIO`` (None: drawn
    from the seed), ``REG_STALL`` and ``RING_SIZES``. ``self.rng`` is the
    test's numpy Generator.
    """

    SEED = 1
    CYCLE_LIMIT = 200_000
    CLOCK_RATIO = 4.0
    # A test that sets CLOCK_RATIO to None runs at a register clock period
    # drawn in this range of core periods from its seed (a generator of its
    # own, so the stimulus drawn from ``self.rng`` stays the same).
    CLOCK_RATIO_RANGE = (1.3, 8.0)
    REG_STALL = 0.0
    RING_SIZES = (16, 16)
    INIT_LIMIT = 20_000
    # Compare FLT_STATUS and the first-error capture with the model when the
    # body has finished (tests that leave faults the model does not model
    # turn it off).
    FINAL_FAULT_CHECK = True

    def mem_config(self):
        return NhMemConfig()

    def cycle_limit(self):
        """CYCLE_LIMIT, or less when NH_CYCLE_LIMIT caps it (bring-up runs)."""
        cap = os.environ.get("NH_CYCLE_LIMIT")
        return min(self.CYCLE_LIMIT, int(cap)) if cap else self.CYCLE_LIMIT

    # ------------------------------------------------------------ phases
    def build_phase(self):
        self.dut = cocotb.top
        self.cfg = NhDutConfig.from_env()
        self.rng = np.random.default_rng(self.SEED)
        if self.CLOCK_RATIO is None:
            ratio_rng = np.random.default_rng([self.SEED, 0xC10C])
            self.CLOCK_RATIO = float(ratio_rng.uniform(*self.CLOCK_RATIO_RANGE))
        self.mem_cfg = self.mem_config()
        self.env = NhEnv("env", self, self.dut, {
            "mem_cfg": self.mem_cfg,
            "clock_ratio": self.CLOCK_RATIO,
            "reg_phase_ps": int(self.rng.integers(0, 2500)),
            "reg_stall": self.REG_STALL,
            "cycle_limit": self.cycle_limit(),
            "rng": self.rng,
        })
        self.model = self.make_model()

    def connect_phase(self):
        targets = [self.env.mem.mem] + ([] if self.model is None else [self.model])
        self.builder = NhJobBuilder(targets, self.RING_SIZES, self.mem_cfg.size)

    def make_model(self):
        from model.nh_model import ModelConfig, NpuModel

        mcfg = ModelConfig.macrocell() if self.cfg.name == "macrocell" else ModelConfig.smallcell()
        return NpuModel(mcfg)

    async def run_phase(self):
        self.raise_objection()
        try:
            self.logger.info(f"register clock period {self.CLOCK_RATIO:.3f} core periods")
            await self.bring_up()
            await self.body()
            if self.FINAL_FAULT_CHECK:
                await self.check_fault_record("fault record at the end of the test")
        finally:
            self.drop_objection()

    async def body(self):
        raise NotImplementedError

    # ------------------------------------------------------------ shortcuts
    @property
    def regs(self):
        return self.env.regs

    @property
    def mem(self):
        return self.env.mem

    @property
    def sb(self):
        return self.env.scoreboard

    @property
    def cycle(self):
        return self.env.clocks.cycle

    async def cycles(self, n):
        await ClockCycles(self.dut.clk, int(n))

    # ------------------------------------------------------------ registers
    async def reg_wr(self, off, value):
        """Register write on the DUT (insisting on OKAY) and on the model."""
        await self.regs.wr(off, value)
        if self.model is not None:
            self.model.reg_write(off, value)

    # ------------------------------------------------------------ bring-up
    async def bring_up(self, enable=True):
        """Reset, wait for the scratchpad initialization, unmask both
        interrupts, program both rings and enable the block."""
        await self.env.clocks.reset()
        await self.wait_init()
        if enable:
            await self.reg_wr(D.REG_IRQ_MASK, 0x3)
            await self.program_rings()
            await self.reg_wr(D.REG_CTRL, 0x1)

    async def wait_init(self):
        start = self.cycle
        while True:
            status = await self.regs.rd(D.REG_STATUS)
            if status & 0x1:
                return
            if self.cycle - start > self.INIT_LIMIT:
                raise AssertionError("STATUS.init_done did not rise after reset")
            await self.cycles(64)

    async def program_rings(self, rings=(0, 1)):
        for r in rings:
            ring = self.builder.rings[r]
            await self.reg_wr(ring_reg(r, D.RING_BASE_LO), ring.base & 0xFFFFFFFF)
            await self.reg_wr(ring_reg(r, D.RING_BASE_HI), ring.base >> 32)
            await self.reg_wr(ring_reg(r, D.RING_SIZE), ring.size)
            await self.reg_wr(ring_reg(r, D.RING_CTRL), 0x1)

    # ------------------------------------------------------------ errors
    def inject_axi_error(self, lo, hi, kind="slverr", side="both"):
        """Error region in the memory agent and the model ('drop' in the agent
        is a response that never comes, 'timeout' in the model)."""
        self.mem_cfg.add_error(lo, hi, kind, side)
        if self.model is not None:
            self.model.axi_error(lo, hi, "timeout" if kind == "drop" else kind, side)

    # ------------------------------------------------------------ jobs
    async def submit(self, ring, descs):
        """Place descriptors in a ring and ring its doorbell (DUT and model).

        The model runs right away: it executes in ring order and has no
        timing, and the ring slots are reused once the DUT retires them. A
        test that makes the DUT abort a job tells the model (``abort_job``)
        before submitting it."""
        prod = self.builder.push(ring, descs)
        await self.reg_wr(ring_reg(ring, D.RING_PROD), prod)
        if self.model is not None:
            self.model.run()
        return prod

    async def ring_state(self, ring):
        cons = await self.regs.rd(ring_reg(ring, D.RING_CONS))
        state = await self.regs.rd(ring_reg(ring, D.RING_STATE))
        return cons & 0xFFFF, state & 0x3

    async def wait_ring(self, ring, prod=None, poll=128, allow_halt=True, limit=None):
        """Wait until ring ``ring`` has retired up to ``prod`` (its producer
        index by default) and is not running, or is halted. Returns
        (cons, state). With ``limit`` (core cycles) a ring that has not got
        there by then fails the test at once with its RING_CONS, RING_STATE
        and STATUS."""
        if prod is None:
            prod = self.builder.rings[ring].prod
        self.env.watchdog.waiting_for = f"ring {ring} to retire up to index {prod}"
        start = self.cycle
        while True:
            cons, state = await self.ring_state(ring)
            done = cons == prod and state != D.RING_ST_RUNNING
            if done or (allow_halt and state == D.RING_ST_HALTED):
                self.builder.rings[ring].retire(cons)
                return cons, state
            if limit is not None and self.cycle - start > limit:
                status = await self.regs.rd(D.REG_STATUS)
                raise AssertionError(
                    f"ring {ring} did not retire up to index {prod} within {limit} cycles: "
                    f"RING_CONS {cons}, RING_STATE {RING_ST_NAMES.get(state, state)}, "
                    f"STATUS {status:#x}")
            await self.cycles(poll)

    async def wait_quiet(self, cycles=64):
        """Let outstanding AXI traffic finish after the rings went idle."""
        for _ in range(200):
            if self.mem.outstanding() == 0:
                break
            await self.cycles(16)
        await self.cycles(cycles)

    # ------------------------------------------------------------ checks
    def check_memory(self, what="memory"):
        """Run the model and compare the whole memory image with it, where the
        model says the bytes are determined."""
        self.model.run()
        size = self.model.cfg.mem_size
        return self.sb.compare_memory(self.mem.image(), self.model.mem_np,
                                      self.model.mem_care(0, size), what)

    def check_record(self, rec_addr, job, status=D.ST_OK):
        return self.sb.compare_record(self.mem.read_bytes(rec_addr, D.REC_BYTES), job, status,
                                      f"record of job {job} at 0x{rec_addr:x}")

    async def check_ring_regs(self, rings=(0, 1)):
        """RING_CONS and RING_STATE of the DUT against the model."""
        for r in rings:
            cons, state = await self.ring_state(r)
            exp_cons = self.model.reg_read(ring_reg(r, D.RING_CONS))
            exp_state = self.model.reg_read(ring_reg(r, D.RING_STATE))
            self.sb.compare_fields(
                {"cons": cons, "state": RING_ST_NAMES.get(state, state)},
                {"cons": exp_cons, "state": RING_ST_NAMES.get(exp_state, exp_state)},
                f"ring {r}")

    async def fault_record(self):
        """Fault-manager capture registers as a dict."""
        src = await self.regs.rd(D.REG_FLT_FIRST_SRC)
        job = await self.regs.rd(D.REG_FLT_FIRST_JOB)
        lo = await self.regs.rd(D.REG_FLT_FIRST_LO)
        hi = await self.regs.rd(D.REG_FLT_FIRST_HI)
        status = await self.regs.rd(D.REG_FLT_STATUS)
        return {
            "valid": src >> 31 & 1,
            "src": src & 0x1F,
            "job": job & 0x1FF,
            "info": ((hi & 0xFF) << 32) | lo,
            "status": status,
        }

    def model_fault_record(self, with_info=None):
        """The model's first-error capture in the form of ``fault_record``;
        the info field is left out where the specification does not fix it."""
        fm = self.model.faults
        if not fm.first_valid:
            return {"valid": 0, "status": fm.status}
        exp = {
            "valid": 1,
            "src": fm.first_src,
            "job": fm.first_job,
            "status": fm.status,
        }
        # The event that set the capture (the latest one with its fields: the
        # capture may have been cleared since earlier events).
        first = None
        for event in reversed(fm.events):
            if (event.src, event.job, event.info) == (fm.first_src, fm.first_job, fm.first_info):
                first = event
                break
        if with_info is None:
            with_info = first is not None and first.info_specified
        if with_info:
            exp["info"] = fm.first_info
        return exp

    async def check_fault_record(self, what="fault record"):
        got = await self.fault_record()
        self.sb.compare_fields(got, self.model_fault_record(), what)
        return got

    async def clear_irq(self):
        await self.reg_wr(D.REG_IRQ_STATUS, 0x3)

    def fill_random(self, nbytes):
        return self.rng.integers(0, 256, size=int(nbytes), dtype=np.uint8)

    # ------------------------------------------------------------ array cases
    async def run_case_jobs(self, cases, first_job, ring, prepare):
        """Run each case as its own job on ``ring``: ``prepare(case, job)``
        places the case and returns its descriptors. Checks that no job halts
        the ring, the memory image against the model after each job and at the
        end, and every completion record; returns the (job, record, case) of
        the jobs that ran."""
        jobs = []
        for i, case in enumerate(cases):
            job = (first_job + i) & 0xFF
            descs, rec = self.builder.job(job, prepare(case, job))
            await self.submit(ring, descs)
            self.logger.info(f"job {job}: {case.describe()}")
            _, state = await self.wait_ring(ring)
            jobs.append((job, rec, case))
            if state == D.RING_ST_HALTED:
                flt = await self.fault_record()
                self.sb.expect(False, f"job {job} halted ring {ring}: fault record {flt}")
                break
            await self.wait_quiet(16)
            self.check_memory(f"memory after job {job}")
        await self.wait_quiet()
        for job, rec, case in jobs:
            self.check_record(rec, job, D.ST_OK)
        self.check_memory()
        return jobs

    def place_case(self, case, job):
        """The default ``prepare`` of run_case_jobs: the case at the bottom of
        the scratchpad, its own descriptors."""
        case.place(self.builder, 0, self.cfg.spad_bytes)
        return case.descriptors(job)

    async def run_array_cases(self, cases, first_job=1, ring=0):
        """Run each NhArrayCase as its own job (operands DMAed in, the ARRAY
        command, the result DMAed out), then check every record, the memory
        image against the model and every INT32 result bit for bit against
        onnxruntime. Returns the number of INT32 results checked."""
        jobs = await self.run_case_jobs(cases, first_job, ring, self.place_case)
        checked = 0
        for job, rec, case in jobs:
            checked += self.check_case_onnx(job, case)
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
        return checked

    def check_case_onnx(self, job, case):
        """The result of an NhArrayCase in memory against onnxruntime: INT32
        bit for bit, INT8 through the specification's requantization formula
        applied to onnxruntime's accumulators. Returns 1 for an INT32 check."""
        raw = self.mem.read_bytes(case.c_mem, case.m_rows * case.out_width())
        if case.p["out_fmt"] == "int32":
            got, ref, what = case.dut_int32(raw), case.onnx_int32(), "INT32"
        else:
            got, ref, what = case.dut_int8(raw), case.onnx_int8(), "INT8"
        bad = int((got != ref).sum())
        self.sb.expect(bad == 0, f"job {job}: {bad} {what} results differ from onnxruntime "
                       "and the requantization formula")
        return int(what == "INT32")

    # ------------------------------------------------------------ aborts
    # Core cycles an abort may take to reach the DMA's write path after the
    # point the test marks (register write answered, or irq_fault high).
    ABORT_GRACE = 16

    def check_no_write_after(self, cycle, what, ranges=None):
        """No write burst accepted after ``cycle`` + ABORT_GRACE carries a
        nonzero WSTRB, and no W beat after it does: nothing landed. With
        ``ranges`` (a list of (lo, hi) byte ranges: the aborted job's
        destinations and record) only beats into them count, so that the
        other ring's job, which rightly runs after the abort, is left out."""
        limit = cycle + self.ABORT_GRACE
        landed = self.mem.writes_after(limit)
        if ranges is not None:
            beat = self.cfg.beat_bytes

            def hits(addr, strb):
                return any(strb >> i & 1 and any(lo <= addr + i < hi for lo, hi in ranges)
                           for i in range(beat))

            landed = [w for w in landed if hits(w[2], w[3])]
        self.sb.expect(not landed, f"{what}: {len(landed)} write beats landed after cycle "
                       f"{limit}, first (AW cycle, W cycle, address, WSTRB) {landed[:1]}")
        late_aw = [b for b in self.mem.wr_log if b["aw_cycle"] > limit]
        zero_beats = sum(1 for b in self.mem.wr_log for c, _, strb in b["w"]
                         if c > limit and strb == 0)
        self.logger.info(f"{what}: after cycle {limit}: {len(late_aw)} write bursts of any job, "
                         f"{zero_beats} W beats with WSTRB zero, {len(landed)} beats landed")

    def record_write(self, rec):
        """The write burst that stored the completion record at ``rec``: the
        last one with a W beat whose strobes cover the record's first byte
        (records are 16 bytes, so one beat may hold several), or None."""
        beat = self.cfg.beat_bytes
        found = None
        for burst in self.mem.wr_log:
            for _, addr, strb in burst["w"]:
                if addr <= rec < addr + beat and strb >> (rec - addr) & 1:
                    found = burst
        return found

    def record_write_cycle(self, rec):
        """AW handshake cycle of ``record_write(rec)``, or None."""
        burst = self.record_write(rec)
        return None if burst is None else burst["aw_cycle"]

    async def wait_status_idle(self, limit=100_000):
        """Wait until STATUS shows no busy engine, no abort in progress and no
        job active; returns the last STATUS value."""
        start = self.cycle
        self.env.watchdog.waiting_for = "STATUS to show idle"
        while True:
            status = await self.regs.rd(D.REG_STATUS)
            if status & 0x2 == 0 and status & 0x8 == 0 and status >> 16 & 1 == 0:
                return status
            if self.cycle - start > limit:
                self.sb.expect(False, f"STATUS stayed {status:#x} (busy, aborting or job active)")
                return status
            await self.cycles(64)

    async def restart_ring(self, ring):
        """RING_CTRL.restart with the enable kept (DUT and model)."""
        await self.reg_wr(ring_reg(ring, D.RING_CTRL), 0x3)

    async def clear_faults(self):
        """Clear the sticky fault status, the first-error capture and the
        interrupt status (DUT and model)."""
        await self.reg_wr(D.REG_FLT_STATUS, 0xFFFFFFFF)
        await self.reg_wr(D.REG_FLT_CLEAR, 0x1)
        await self.reg_wr(D.REG_IRQ_STATUS, 0x3)

    def copy_job(self, job, nbytes, chan_in=0, chan_out=1, ring=0, **job_kw):
        """A job that reads ``nbytes`` random bytes into the scratchpad and
        writes them back elsewhere; returns (descriptors, record, dst)."""
        src = self.builder.put(self.fill_random(nbytes), offset=int(self.rng.integers(0, 8)))
        dst = self.builder.alloc(nbytes + 16, offset=int(self.rng.integers(0, 8)))
        spad = int(self.rng.integers(0, 64)) * 8
        body = [D.dma(job, chan_in, "rd", src, spad, nbytes),
                D.dma(job, chan_out, "wr", dst, spad, nbytes, fence=True)]
        descs, rec = self.builder.job(job, body, ring=ring, **job_kw)
        return descs, rec, dst

    def long_body(self, job, blocks, block_bytes, max_len=7, dsts=None):
        """DMA traffic that keeps reads and writes in flight for a while: each
        block is read on one channel and written back on another, unfenced.
        The (lo, hi) byte range of every destination is appended to ``dsts``
        when it is given."""
        body = []
        for i in range(blocks):
            src = self.builder.put(self.fill_random(block_bytes), offset=i % 8)
            dst = self.builder.alloc(block_bytes + 8, offset=(3 * i) % 8)
            if dsts is not None:
                dsts.append((dst, dst + block_bytes))
            spad = (i * block_bytes) % (self.cfg.spad_bytes // 2)
            body.append(D.dma(job, i % 2, "rd", src, spad, block_bytes, max_len=max_len))
            body.append(D.dma(job, 2 + i % 2, "wr", dst, spad, block_bytes, max_len=max_len))
        return body

    def resync_model(self):
        """After a reset of the DUT: a fresh model (reset state) whose memory
        image is the DUT's memory as it stands, and rings back at index 0."""
        self.model = self.make_model()
        self.model.write(0, bytes(self.mem.mem.mem[:self.model.cfg.mem_size]))
        self.builder.targets = [self.env.mem.mem, self.model]
        for ring in self.builder.rings:
            ring.prod = 0
            ring.cons = 0
