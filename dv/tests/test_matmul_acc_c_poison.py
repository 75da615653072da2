"""A grouped INT8 MATMUL with ACC_C whose INT32 partial holds a poisoned
word: the vector unit's POISON event.

SPAD_DBE and POISON at log severity. One job brings A, B, the parameter
records, the INT32 partial and a fill of the output region into the
scratchpad, with the ECC injection armed (word mode, two bits) on the first
word of the partial, so that the DMA's write of that word stores it
poisoned; FENCE; a GROUPED INT8 MATMUL with ACC_C (M = 2 * ARRAY_ROWS, so
two row tiles, N = ARRAY_COLS, row-major partial) reading that partial;
the output copied to memory; JOB_END.

Expected (Descriptors, "Statuses": a command that ends with a nonzero status
raises the matching fault event; Fault sources, "Info field": the vector
unit's POISON for a poisoned ACC_C partial names the scratchpad byte
address of the tile's first poisoned partial word, one event per tile),
from the model (``nh_ecc``): the completion record with status POISON,
FLT_STATUS SPAD_DBE | POISON, the rise of FLT_COUNT9, FLT_COUNT10 and
ECC_DBE_COUNT, the events at the fault manager's inputs (the scratchpad's
SPAD_DBE with client VEC and the word, the vector unit's POISON with the
word's byte address), a first-error capture that is one of them (the
specification does not order them), the ring still running, and the memory
image, in which the outputs of the poisoned row tile are not determined
(what such a tile stores is not fixed). The second row tile's INT8 outputs
are also checked against an independent NumPy evaluation of the ACC_C
formula.
"""

import numpy as np
import pyuvm

from env.nh_base_test import with_sev
from env.nh_fault_event_monitor import NhFaultEventMonitor
from env.nh_matmul_mode_test import NhMatmulModeTest, requant_ref, round8, wrap32
from env.nh_poison_checks import NhPoisonChecks
from model import nh_desc as D

CONFIGS = ("smallcell", )
SEED_ACC_C_POISON = 0xACC9
SEV_LOG = 0
GROUP_K = 8
SACC = 0x2000


@pyuvm.test()
class TestMatmulAccCPoison(NhPoisonChecks, NhMatmulModeTest):
    """Poisoned ACC_C partial: status POISON, SPAD_DBE and the vector unit's POISON."""

    SEED = SEED_ACC_C_POISON
    CYCLE_LIMIT = 300_000
    FINAL_FAULT_CHECK = False

    async def body(self):
        rng, cfg = self.rng, self.cfg
        flt = NhFaultEventMonitor(self.dut, self.env.clocks)
        flt.start()
        sev0 = with_sev(with_sev(D.SEV0_RESET, D.FLT_SPAD_DBE, SEV_LOG), D.FLT_POISON, SEV_LOG)
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        job = 0x61
        m, n = 2 * cfg.array_rows, cfg.array_cols
        k = n * GROUP_K
        a, a_img, a_st, b, b_img, _ = self.operands(m, n, k, True, 0, False, True)
        bias = rng.integers(-3000, 3000, n)
        zb = rng.integers(-128, 128, n)
        mult = rng.integers(1 << 28, 1 << 30, n)
        shift = rng.integers(4, 12, n)
        recs = D.param_records(bias, mult, shift, zb)
        acc_st = round8(4 * n)
        partial = rng.integers(-(1 << 20), 1 << 20, (m, n))
        p_img = np.zeros((m, acc_st), dtype=np.uint8)
        p_img[:, :4 * n] = (partial.astype("<i4").view(np.uint8)).reshape(m, 4 * n)
        c_st = round8(n)
        c_bytes = m * c_st
        fill = self.fill_random(c_bytes)
        word = SACC // 8
        before = await self.poison_counts()
        model_before = self.model_poison_counts()
        await self.reg_wr(D.REG_INJ_ADDR, word)
        await self.reg_wr(D.REG_INJ_CTRL, 0x5 | 9 << 8 | 40 << 16)
        body = [self.rows_in(job, 1, a_img, self.SA),
                self.bytes_in(job, 2, b_img.tobytes(), self.SB),
                self.bytes_in(job, 3, recs, self.SP),
                self.rows_in(job, 0, p_img, SACC),
                D.fence(job),
                self.bytes_in(job, 0, fill, self.SC),
                D.fence(job),
                D.matmul(job, self.SA, self.SB, self.SC, self.SP, m, n, k, a_st, 0, c_st,
                         a_signed=False, b_signed=True, out_fmt="int8", bias=True,
                         grouped=True, group_k=GROUP_K, acc=SACC, acc_stride=acc_st)]
        out, c_mem = self.spad_out(job, 1, self.SC, c_bytes, fence=True)
        body.append(out)
        n_events = len(self.model.faults.events)
        flt.clear()
        rec, state = await self.run_job(job, body)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        flt.running = False
        what = f"ACC_C partial word {word:#x} poisoned"
        self.sb.expect(word in self.model.ecc.poisoned,
                       f"{what}: the model did not poison the word")
        exp_status = next((r.status for r in self.model.records if r.addr == rec), None)
        self.sb.expect(exp_status == D.ST_POISON, f"{what}: model record status {exp_status}, "
                       "the case expects POISON")
        self.check_record(rec, job, exp_status)
        exp_state = self.model.reg_read(D.REG_RING0 + D.RING_STATE)
        self.sb.expect(state == exp_state, f"{what}: ring 0 state {state}, model {exp_state}")

        # Fault state against the model.
        await self.check_poison_faults(what, n_events, before, model_before, flt)
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, f"{what}: irq_fault low")

        # Outputs: the memory image against the model, the unpoisoned row
        # tile against NumPy.
        self.check_all(f"{what}: memory")
        acc = self.reference_acc(a, b, np.asarray(zb, np.int64), 0, True, GROUP_K)
        v = wrap32(wrap32(acc + partial) + bias[None, :])
        ref = requant_ref(v, mult, shift, 0, True) & 0xFF
        raw = np.frombuffer(self.mem.read_bytes(c_mem, c_bytes), np.uint8)
        outs = self.elements(raw, m, n, c_st, 1, False)
        rows = slice(cfg.array_rows, m)
        bad = int((outs[rows] != ref[rows]).sum())
        self.sb.expect(bad == 0, f"{what}: {bad} INT8 outputs of the second row tile differ "
                       "from NumPy")
