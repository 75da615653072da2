"""A double-bit error consumed by the operand sequencer or the vector unit at
the default severities: SPAD_DBE and the consumer's POISON.

Fault sources, "Info field": a poisoned word consumed by the operand
sequencer (an operand word) or by the vector unit (a parameter record word,
an ACC_C partial word, a VEC operand word) raises that unit's POISON event
with the documented info also when the job's abort (here the SPAD_DBE
event's, at its default severity abort) reaches the unit first; so one
consumed double-bit error records both SPAD_DBE and the consumer's POISON.

Each round: job 1 brings the operands into the scratchpad with the ECC
injection armed (word mode, two bits) on one word, so that the DMA's write
stores it poisoned; FENCE; JOB_END. Job 2 runs one consuming command and a
DMA of its result to memory fenced after it. FLT_SEV0 and FLT_SEV1 keep
their reset values. Rounds (smallcell shapes; every poisoned word is read
once by the command):

* an A word (row 1) and a B word of an INT8 MATMUL of one tile: client OPA
  or OPB, the operand sequencer's POISON with the word's byte address;
* word 0 of a parameter record (column 0) of an INT8 MATMUL of one tile:
  client VEC, the vector unit's POISON with the word's byte address;
* the first INT32 partial word, and the last word of the last row, of a
  GROUPED INT8 MATMUL with ACC_C of one tile: client VEC, the vector unit's
  POISON with the word's byte address;
* an A word (row 2) of a CVT and a B word (row 1) of an ADD: client VEC,
  the vector unit's POISON with the word's byte address.

Expected values come from the model (``nh_ecc`` and ``nh_model``: the
events, their infos, FLT_STATUS, the rise of FLT_COUNT9, FLT_COUNT10 and
ECC_DBE_COUNT, the ring state, the memory image); the test also requires
that the model's events are exactly the scratchpad's SPAD_DBE with the
round's client and word and one POISON with the word's byte address, and
that FLT_COUNT10 rose by one. The fault event monitor shows each event at
the fault manager's inputs; the first-error capture is one of the two (the
specification does not order them). The job aborts: no completion record,
ring 0 halted, STATUS idle, no AXI write after job 2 was submitted and none
lands after irq_fault. After RING_CTRL.restart a clean job completes.
"""

import dataclasses

import numpy as np
import pyuvm

from env.nh_fault_event_monitor import NhFaultEventMonitor
from env.nh_matmul_mode_test import NhMatmulModeTest, round8
from env.nh_poison_checks import NhPoisonChecks
from model import nh_desc as D
from model import nh_ecc
from model import nh_vec

CONFIGS = ("smallcell", )
SEED_POISON_DEFAULT_SEV = 0x9D5E
ALL = 0xFFFFFFFF
GROUP_K = 8
SACC = 0x2000  # ACC_C partial
SVA, SVB, SVC = 0x2400, 0x2800, 0x2C00  # VEC operands and result
MATMUL_K = 16
VEC_ROWS = 4


@pyuvm.test()
class TestPoisonDefaultSev(NhPoisonChecks, NhMatmulModeTest):
    """Operand sequencer and vector unit POISON with SPAD_DBE at abort."""

    SEED = SEED_POISON_DEFAULT_SEV
    CYCLE_LIMIT = 400_000
    RING_SIZES = (32, 16)

    def make_model(self):
        model = super().make_model()
        model.cfg = dataclasses.replace(model.cfg, vector_ops=True)
        return model

    async def body(self):
        self.flt = NhFaultEventMonitor(self.dut, self.env.clocks)
        self.flt.start()
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.reg_wr(D.REG_FLT_SEV1, D.SEV1_RESET)
        await self.reg_wr(D.REG_FLT_MASK, ALL)
        job = 0x71
        for name, case in (("MATMUL A word", lambda j: self.matmul_case(j, "a")),
                           ("MATMUL B word", lambda j: self.matmul_case(j, "b")),
                           ("parameter record word 0", lambda j: self.matmul_case(j, "p")),
                           ("ACC_C partial word 0", lambda j: self.acc_c_case(j, False)),
                           ("ACC_C partial, last word", lambda j: self.acc_c_case(j, True)),
                           ("CVT A word", lambda j: self.vec_case(j, "cvt")),
                           ("ADD B word", lambda j: self.vec_case(j, "add"))):
            await self.poison_round(name, job, *case(job + 1))
            job += 3
        self.flt.running = False

    # ------------------------------------------------------------ cases
    def matmul_case(self, job, side):
        """One INT8 MATMUL tile (M = ARRAY_ROWS, N = ARRAY_COLS, K = 16):
        (loads, poisoned word, client, work)."""
        m, n, k = self.cfg.array_rows, self.cfg.array_cols, MATMUL_K
        _, a_img, a_st, _, b_img, b_st = self.operands(m, n, k, False, 0, False, True)
        recs = D.param_records(self.rng.integers(-3000, 3000, n),
                               self.rng.integers(1 << 28, 1 << 30, n),
                               self.rng.integers(4, 12, n), self.rng.integers(-128, 128, n))
        c_st = round8(n)
        loads = [self.rows_in(job - 1, 0, a_img, self.SA),
                 self.rows_in(job - 1, 1, b_img, self.SB),
                 self.bytes_in(job - 1, 2, recs, self.SP),
                 self.bytes_in(job - 1, 3, self.fill_random(m * c_st), self.SC)]
        word, client = {
            "a": ((self.SA + a_st) >> 3, D.SC_OPA),
            "b": ((self.SB + 2 * b_st + 8) >> 3, D.SC_OPB),
            "p": (self.SP >> 3, D.SC_VEC),
        }[side]
        out, _ = self.spad_out(job, 1, self.SC, m * c_st, fence=True)
        work = [D.matmul(job, self.SA, self.SB, self.SC, self.SP, m, n, k, a_st, b_st, c_st,
                         a_signed=False, b_signed=True, out_fmt="int8", bias=True), out]
        return loads, word, client, work

    def acc_c_case(self, job, last):
        """A GROUPED INT8 MATMUL with ACC_C of one tile whose first partial
        word (``last`` False) or the last word of its last row is poisoned
        (the last drain vector's partial: its event comes latest)."""
        m, n = self.cfg.array_rows, self.cfg.array_cols
        k = n * GROUP_K
        _, a_img, a_st, _, b_img, _ = self.operands(m, n, k, True, 0, False, True)
        recs = D.param_records(self.rng.integers(-3000, 3000, n),
                               self.rng.integers(1 << 28, 1 << 30, n),
                               self.rng.integers(4, 12, n), self.rng.integers(-128, 128, n))
        acc_st = round8(4 * n)
        partial = self.rng.integers(-(1 << 20), 1 << 20, (m, n))
        p_img = np.zeros((m, acc_st), dtype=np.uint8)
        p_img[:, :4 * n] = partial.astype("<i4").view(np.uint8).reshape(m, 4 * n)
        c_st = round8(n)
        loads = [self.rows_in(job - 1, 1, a_img, self.SA),
                 self.bytes_in(job - 1, 2, b_img.tobytes(), self.SB),
                 self.bytes_in(job - 1, 3, recs, self.SP),
                 self.rows_in(job - 1, 0, p_img, SACC)]
        out, _ = self.spad_out(job, 1, self.SC, m * c_st, fence=True)
        work = [D.matmul(job, self.SA, self.SB, self.SC, self.SP, m, n, k, a_st, 0, c_st,
                         a_signed=False, b_signed=True, out_fmt="int8", bias=True,
                         grouped=True, group_k=GROUP_K, acc=SACC, acc_stride=acc_st), out]
        word = (SACC + (m - 1) * acc_st + 4 * n - 8 if last else SACC) >> 3
        return loads, word, D.SC_VEC, work

    def vec_case(self, job, op):
        """CVT of INT8 A to FP32 (A word of row 2 poisoned) or ADD of two
        FP32 tensors (B word of row 1 poisoned)."""
        rows = VEC_ROWS
        if op == "cvt":
            cols, a_st = 16, 16
            a = self.rng.integers(-128, 128, (rows, cols)).astype(np.int8).tobytes()
            loads = [self.bytes_in(job - 1, 0, a, SVA)]
            word = (SVA + 2 * a_st) >> 3
            cmd = nh_vec.vec(job, "cvt", rows, cols, SVA, a_st, SVC, 4 * cols, a_fmt="int8",
                             a_signed=True, out_fmt="fp32")
        else:
            cols, a_st = 8, 32
            a = self.rng.normal(size=(rows, cols)).astype(np.float32).tobytes()
            b = self.rng.normal(size=(rows, cols)).astype(np.float32).tobytes()
            loads = [self.bytes_in(job - 1, 0, a, SVA), self.bytes_in(job - 1, 1, b, SVB)]
            word = (SVB + a_st + 8) >> 3
            cmd = nh_vec.vec(job, "add", rows, cols, SVA, a_st, SVC, 4 * cols, b=SVB,
                             b_stride=a_st, b_mode="tensor")
        loads.append(self.bytes_in(job - 1, 2, self.fill_random(rows * 4 * cols), SVC))
        out, _ = self.spad_out(job, 1, SVC, rows * 4 * cols, fence=True)
        return loads, word, D.SC_VEC, [cmd, out]

    # ------------------------------------------------------------ one round
    async def poison_round(self, what, job, loads, word, client, work):
        bit0 = int(self.rng.integers(0, 72))
        bit1 = int((bit0 + self.rng.integers(1, 72)) % 72)
        what = f"{what} ({word:#x}, bits {bit0} and {bit1})"
        await self.reg_wr(D.REG_INJ_ADDR, word)
        await self.reg_wr(D.REG_INJ_CTRL, 0x5 | bit0 << 8 | bit1 << 16)

        # Job 1: the operands, one word stored poisoned.
        descs, rec1 = self.builder.job(job, loads + [D.fence(job)])
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec1, job, D.ST_OK)
        inj = await self.regs.rd(D.REG_INJ_CTRL)
        self.sb.expect(inj & 1 == 0, f"{what}: INJ_CTRL.arm still set after job {job:#x}")
        self.sb.expect(word in self.model.ecc.poisoned,
                       f"{what}: the model did not poison the word")

        # Job 2: the consuming command and the fenced store of its result.
        job2 = job + 1
        before, model_before = await self.poison_counts(), self.model_poison_counts()
        n_events = len(self.model.faults.events)
        descs, rec2 = self.builder.job(job2, work)
        self.env.irq.clear()
        self.flt.clear()
        submitted = self.cycle
        await self.submit(0, descs)
        await self.env.irq.wait_level("irq_fault", 1)
        fault_cycle = self.env.irq.rises("irq_fault")[0]
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()

        # The model's events are the rule's: SPAD_DBE of the round's client
        # and word, the consumer's POISON with the word's byte address.
        exp_events, status, after = await self.check_poison_faults(
            what, n_events, before, model_before, self.flt)
        rule = [(D.FLT_SPAD_DBE, job2, nh_ecc.dbe_info(client, word)),
                (D.FLT_POISON, job2, nh_ecc.poison_info(word))]
        self.sb.expect(sorted(exp_events) == sorted(rule),
                       f"{what}: model events {exp_events}, the case expects {rule}")
        both = 1 << D.FLT_SPAD_DBE | 1 << D.FLT_POISON
        self.sb.expect(status == both, f"{what}: FLT_STATUS {status:#x}, expected {both:#x}")
        rise = after[D.FLT_POISON] - before[D.FLT_POISON]
        self.sb.expect(rise == 1, f"{what}: FLT_COUNT{D.FLT_POISON} rose by {rise}, not one")

        # The job aborted: nothing written to memory, ring halted.
        landed = [b for b in self.mem.wr_log if b["aw_cycle"] > submitted]
        self.sb.expect(not landed, f"{what}: {len(landed)} AXI write bursts after job {job2:#x} "
                       f"was submitted, first {landed[:1]}")
        self.check_no_write_after(fault_cycle, what)
        exp_state = self.model.reg_read(D.REG_RING0 + D.RING_STATE)
        self.sb.expect(state == exp_state == D.RING_ST_HALTED,
                       f"{what}: ring 0 state {state}, model {exp_state}")
        self.sb.expect(self.mem.read_bytes(rec2, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote a completion record")
        await self.check_ring_regs()
        self.check_memory(f"{what}: memory after the abort")

        # Recovery: a clean job.
        await self.clear_faults()
        await self.restart_ring(0)
        self.env.irq.clear()
        descs, rec3, _ = self.copy_job(job + 2, 8 * self.cfg.beat_bytes)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec3, job + 2, D.ST_OK)
        self.check_memory(f"{what}: memory after the clean job")
