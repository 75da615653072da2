"""A double-bit error consumed by FTAB_LOAD, IMP_LOAD, IMP_ADD or the ATTN
slot header and parameter reads at the default severities: SPAD_DBE and
the consumer's POISON.

Fault sources, "Info field"; vector unit page, "Function table";
importance tables page, "Commands"; attention sequencer page,
"Descriptor": a poisoned word that the vector unit's table load, the
SELECT engine (IMP_LOAD, IMP_ADD) or the attention sequencer (slot header,
parameter record) has received raises that unit's POISON event, naming the
word's scratchpad byte address, also when the job's abort (here the
SPAD_DBE event's, at its default severity abort) reaches the unit first;
so one consumed double-bit error records both SPAD_DBE and POISON.

Each round is one job, FLT_SEV0 and FLT_SEV1 at their reset values:
JOB_BEGIN; a DMA of 8 KiB (in the macrocell at least the importance table
image) of data into scratchpad 0x0 (for ATTN also a 16-byte keep-list slot,
header and four indices, into slot 0); FENCE; the test waits until these
retire, then arms the ECC injection (word mode, two bits) on the target
word; a DMA of the target word's 8 bytes from memory (the write that takes
the injection); FENCE; the consumer; FENCE; JOB_END. Consumers and
poisoned words:

* FTAB_LOAD of regions 0 and 1 from 0x0: image words 0, 21, 63, 64, 100,
  126 and 127 (the first and the last included); client VEC;
* IMP_LOAD of a legal image at 0x0: the header word, the head-bits word,
  a token-bits word, a head-score word, a token-score word and the last
  word; client SEL;
* IMP_CLEAR, then IMP_ADD of 64 token values from 0x0: value words 0, 15
  and 31; client SEL;
* FTAB_LOAD of the exp and recip regions of the function table, FENCE,
  then a single-query ATTN (H 1, D 16, T 8, KL_EN and KL_TOKENS on slot 0,
  parameter record at 0x200), and the same as MANY with two queries: the
  slot header word, the record's first word (0x200) and its second word
  (0x208); client SEL.

Expected values come from the model (``nh_ecc``, ``nh_model``,
``nh_attn_model``) through the shared checks of ``NhPoisonChecks``: the
events at the fault manager's inputs (POISON's flt_info included),
FLT_STATUS, the rises of FLT_COUNT9, FLT_COUNT10 and ECC_DBE_COUNT, the
capture (one of the model's events); the test also requires that the
model's events are exactly the rule's (SPAD_DBE of the round's client and
word, one POISON with the word's byte address), FLT_STATUS 0x600 and that
the POISON event reaches the fault manager before the abort's drain ends
(``cp_aborting`` falls). The job aborts: no completion record, ring 0
halted as the model has it, STATUS idle, no AXI write after the second part
was submitted; after RING_CTRL.restart a copy job completes.
"""

import struct

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge

from env.nh_attn_test import NhAttnTest, f32_bits
from env.nh_fault_event_monitor import NhFaultEventMonitor
from env.nh_poison_checks import NhPoisonChecks
from env.nh_vec_test import image_words
from model import nh_attn_model as am
from model import nh_desc as D
from model import nh_ecc
from model import nh_vec

CONFIGS = ("smallcell", "macrocell")
SEED_POISON_CONSUMERS = 0x9C05
ALL = 0xFFFFFFFF
DATA_BYTES = 0x2000
# FTAB_LOAD of regions 0 and 1: image words poisoned in turn.
FTAB_REGIONS = 0x3
FTAB_POSITIONS = (0, 21, 63, 64, 100, 126, 127)
# IMP_ADD: 64 token values (32 words) from 0x0, value words poisoned.
IMP_ADD_VALUES = 64
IMP_ADD_POSITIONS = (0, 15, 31)
# The ATTN of the report: H 1, D 16, T 8, four kept tokens, parameter
# record at 0x200, Q at 0x300, O at 0x400, the function-table image at
# 0x1000 and the work area at 0x1800; also as MANY with two queries.
ATTN_H, ATTN_D, ATTN_T = 1, 16, 8
ATTN_TOKENS = (1, 2, 5, 6)
ATTN_NQ = 2  # queries of the MANY form
ATTN_PARAM = 0x200
ATTN_Q = 0x300
ATTN_O = 0x400
ATTN_TABLE = 0x1000
ATTN_WORK = 0x1800
# Core cycles within which the first part of a round (the 8 KiB DMA) retires.
LOAD_LIMIT = 50_000


@pyuvm.test()
class TestPoisonConsumersDefaultSev(NhPoisonChecks, NhAttnTest):
    """SELECT engine, table load and attention sequencer POISON with
    SPAD_DBE at abort."""

    SEED = SEED_POISON_CONSUMERS
    CYCLE_LIMIT = 1_500_000

    async def body(self):
        self.flt = NhFaultEventMonitor(self.dut, self.env.clocks)
        self.flt.start()
        self.abort_ends = []
        cocotb.start_soon(self.watch_abort_end())
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.reg_wr(D.REG_FLT_SEV1, D.SEV1_RESET)
        await self.reg_wr(D.REG_FLT_MASK, ALL)
        self.data_bytes = max(DATA_BYTES, -(-self.image_bytes // 64) * 64)
        rounds = [(f"FTAB_LOAD image word {p}", self.ftab_case, p) for p in FTAB_POSITIONS]
        img_words = self.image_bytes // 8
        heads_word = (16 + self.cfg.max_tokens // 8) // 8
        for name, p in (("header", 0), ("head bits", 1), ("token bits", 2),
                        ("head score", heads_word), ("token score", (img_words + heads_word) // 2),
                        ("last", img_words - 1)):
            rounds.append((f"IMP_LOAD image word {p} ({name})", self.imp_load_case, p))
        rounds += [(f"IMP_ADD value word {p}", self.imp_add_case, p) for p in IMP_ADD_POSITIONS]
        rounds += [(f"ATTN {name}", self.attn_case, name)
                   for name in ("slot header", "record word 0", "record word 1",
                                "MANY slot header", "MANY record word 0",
                                "MANY record word 1")]
        job = 0x21
        for what, case, pos in rounds:
            await self.poison_round(what, job, *case(job, pos))
            job += 2
        self.flt.running = False

    # ------------------------------------------------------------ cases
    def ftab_case(self, job, pos):
        """(pieces [(scratchpad address, bytes)] brought in first, poisoned
        word, client, consumer descriptors)."""
        data = self.fill_random(self.data_bytes)
        return [(0x0, data)], pos, D.SC_VEC, [nh_vec.ftab_load(job, FTAB_REGIONS, 0x0)]

    def imp_load_case(self, job, pos):
        cfg = self.cfg
        data = self.fill_random(self.data_bytes)
        img = np.zeros(self.image_bytes, dtype=np.uint8)
        img[0:4] = [cfg.max_tokens & 0xFF, cfg.max_tokens >> 8, cfg.max_heads, 0]
        img[8:10] = np.frombuffer(struct.pack("<H", (1 << cfg.max_heads) - 1), dtype=np.uint8)
        img[16:16 + cfg.max_tokens // 8] = self.fill_random(cfg.max_tokens // 8)
        scores = self.rng.random(cfg.max_heads + cfg.max_tokens).astype("<f4")
        off = 16 + cfg.max_tokens // 8
        img[off:] = np.frombuffer(scores.tobytes(), dtype=np.uint8)
        data[:self.image_bytes] = img
        return [(0x0, data)], pos, D.SC_SEL, [D.imp_load(job, 0x0)]

    def imp_add_case(self, job, pos):
        cfg = self.cfg
        data = self.fill_random(self.data_bytes)
        values = self.rng.random(IMP_ADD_VALUES).astype("<f4")
        data[:4 * IMP_ADD_VALUES] = np.frombuffer(values.tobytes(), dtype=np.uint8)
        return [(0x0, data)], pos, D.SC_SEL, [
            D.imp_clear(job, cfg.max_tokens, cfg.max_heads),
            D.imp_add(job, 0x0, 0, IMP_ADD_VALUES)]

    def attn_case(self, job, which):
        """The report's ATTN: the function table, Q and the parameter record
        in the data, the slot in slot 0, K and V in memory; the MANY form
        has ATTN_NQ queries (list positions 0 and 1)."""
        many = which.startswith("MANY ")
        which = which.removeprefix("MANY ")
        nq = ATTN_NQ if many else 1
        data = self.fill_random(self.data_bytes)
        words = image_words()
        packed = []
        for g in range(D.FTAB_REGIONS):
            if self.TABLE_REGIONS >> g & 1:
                packed += words[g * D.FTAB_SEGS:(g + 1) * D.FTAB_SEGS]
        table = np.frombuffer(nh_vec.image_bytes(packed), dtype=np.uint8)
        data[ATTN_TABLE:ATTN_TABLE + table.size] = table
        c = self.random_case(ATTN_H, ATTN_D, ATTN_T, tokens=list(ATTN_TOKENS))
        row = ATTN_H * ATTN_D
        par = D.attn_params(f32_bits(c.scale), c.l_thr, f32_bits(c.out_scale))
        data[ATTN_PARAM:ATTN_PARAM + len(par)] = np.frombuffer(par, dtype=np.uint8)
        q = self.rng.integers(-128, 128, nq * row)
        data[ATTN_Q:ATTN_Q + nq * row] = (q & 0xFF).astype(np.uint8)
        f = dict(many=many, nq=nq, h=ATTN_H, dim=ATTN_D, nibble=False, imp=False, t=ATTN_T)
        work_bytes = am.work_bytes(f, self.model.cfg, len(ATTN_TOKENS), ATTN_H)
        if ATTN_WORK + work_bytes > self.data_top:
            raise ValueError("the ATTN work area does not fit below the selector's area")
        k_mem = self.put_rows((c.k & 0xFF).astype(np.uint8).reshape(ATTN_T, row), row)
        v_mem = self.put_rows((c.v & 0xFF).astype(np.uint8).reshape(ATTN_T, row), row)
        slot = self.slot_addr(0)
        keep = np.frombuffer(D.keep_slot(list(ATTN_TOKENS)), dtype=np.uint8)
        word = {"slot header": slot, "record word 0": ATTN_PARAM,
                "record word 1": ATTN_PARAM + 8}[which] // 8
        consumer = [nh_vec.ftab_load(job, self.TABLE_REGIONS, ATTN_TABLE), D.fence(job),
                    D.attn(job, ATTN_H, ATTN_D, ATTN_T, ATTN_Q, ATTN_O, row, k_mem, v_mem,
                           ATTN_WORK, ATTN_PARAM, nq=nq, many=many, kl=0, kl_tokens=True,
                           v_tstride=row)]
        return [(0x0, data), (slot, keep)], word, D.SC_SEL, consumer

    async def watch_abort_end(self):
        """Cycles in which ``cp_aborting`` falls: the abort's drain has ended
        (every engine quiesced; Unit interfaces, "Register file and command
        processor")."""
        top = self.dut.u_top
        while True:
            await FallingEdge(top.cp_aborting)
            if not self.env.clocks.in_reset:
                self.abort_ends.append(self.cycle)

    # ------------------------------------------------------------ one round
    async def wait_cons(self, ring, index, limit):
        """Wait until RING_CONS of ``ring`` reaches ``index`` (inside an open
        job the ring stays running); fails the test after ``limit``
        cycles."""
        start = self.cycle
        self.env.watchdog.waiting_for = f"ring {ring} RING_CONS to reach {index}"
        while True:
            cons, state = await self.ring_state(ring)
            if cons == index:
                return
            if state == D.RING_ST_HALTED or self.cycle - start > limit:
                raise AssertionError(f"ring {ring} at RING_CONS {cons}, state {state}: the "
                                     f"first part of the round did not retire to {index}")
            await self.cycles(64)

    async def poison_round(self, what, job, pieces, word, client, consumer):
        bit0 = int(self.rng.integers(0, 72))
        bit1 = int((bit0 + self.rng.integers(1, 72)) % 72)
        what = f"{what} (word {word:#x}, bits {bit0} and {bit1})"
        ring0 = self.builder.rings[0]
        before, model_before = await self.poison_counts(), self.model_poison_counts()
        n_events = len(self.model.faults.events)
        self.env.irq.clear()
        self.flt.clear()
        self.abort_ends.clear()

        # Part one: the data (and the slot), retired before the injection.
        loads = []
        word_src = None
        for chan, (spad, piece) in enumerate(pieces):
            src = self.builder.put(piece.tobytes())
            loads.append(D.dma(job, chan, "rd", src, spad, piece.size))
            if spad <= 8 * word < spad + piece.size:
                word_src = src + 8 * word - spad
        loads.append(D.fence(job))
        rec = self.builder.rec_alloc()
        self.builder.records.append((rec, job, 0))
        prod = await self.submit(0, [D.job_begin(job)] + loads)
        await self.wait_cons(0, prod, LOAD_LIMIT)
        await self.reg_wr(D.REG_INJ_ADDR, word)
        await self.reg_wr(D.REG_INJ_CTRL, 0x5 | bit0 << 8 | bit1 << 16)

        # Part two: the write that takes the injection (the word's own
        # bytes again), the consumer.
        part2 = [D.dma(job, 2, "rd", word_src, 8 * word, 8), D.fence(job)] + consumer
        part2 += [D.fence(job), D.job_end(job, rec)]
        submitted = self.cycle
        await self.submit(0, part2)
        self.sb.expect(word in self.model.ecc.poisoned,
                       f"{what}: the model did not poison the word")
        await self.env.irq.wait_level("irq_fault", 1)
        fault_cycle = self.env.irq.rises("irq_fault")[0]
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        inj = await self.regs.rd(D.REG_INJ_CTRL)
        self.sb.expect(inj & 1 == 0, f"{what}: INJ_CTRL.arm still set")

        # The model's events are the rule's: SPAD_DBE of the round's client
        # and word, the consumer's POISON with the word's byte address.
        exp_events, status, after = await self.check_poison_faults(
            what, n_events, before, model_before, self.flt)
        rule = [(D.FLT_SPAD_DBE, job, nh_ecc.dbe_info(client, word)),
                (D.FLT_POISON, job, nh_ecc.poison_info(word))]
        self.sb.expect(sorted(exp_events) == sorted(rule),
                       f"{what}: model events {exp_events}, the case expects {rule}")
        both = 1 << D.FLT_SPAD_DBE | 1 << D.FLT_POISON
        self.sb.expect(status == both, f"{what}: FLT_STATUS {status:#x}, expected {both:#x}")
        rise = after[D.FLT_POISON] - before[D.FLT_POISON]
        self.sb.expect(rise == 1, f"{what}: FLT_COUNT{D.FLT_POISON} rose by {rise}, not one")
        # The unit is quiesced only once its event has left: the event
        # reaches the fault manager before the abort's drain ends.
        poison = [e["cycle"] for e in self.flt.of(D.FLT_POISON)]
        ends = self.abort_ends[:1]
        self.sb.expect(bool(poison) and bool(ends) and max(poison) <= ends[0],
                       f"{what}: POISON at the fault manager in cycles {poison}, the abort's "
                       f"drain ended (cp_aborting fell) in {ends}")

        # The job aborted: nothing written to memory, ring halted.
        landed = [b for b in self.mem.wr_log if b["aw_cycle"] > submitted]
        self.sb.expect(not landed, f"{what}: {len(landed)} AXI write bursts after the second "
                       f"part was submitted, first {landed[:1]}")
        self.check_no_write_after(fault_cycle, what)
        exp_state = self.model.reg_read(D.REG_RING0 + D.RING_STATE)
        self.sb.expect(state == exp_state == D.RING_ST_HALTED,
                       f"{what}: ring 0 state {state}, model {exp_state}")
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote a completion record")
        await self.check_ring_regs()
        self.check_memory(f"{what}: memory after the abort")
        self.logger.info(f"{what}: ring 0 at {ring0.cons}, FLT_STATUS {status:#x}, POISON in "
                         f"cycles {poison}, cp_aborting fell in {ends}")

        # Recovery: a clean job.
        await self.clear_faults()
        await self.restart_ring(0)
        self.env.irq.clear()
        descs, rec2, _ = self.copy_job(job + 1, 8 * self.cfg.beat_bytes)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.check_record(rec2, job + 1, D.ST_OK)
        self.check_memory(f"{what}: memory after the clean job")
