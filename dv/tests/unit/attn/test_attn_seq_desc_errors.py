"""Descriptor errors, FTAB and POISON: every descriptor error the page
lists (H, D, T, NQ out of range; NQ above 1 or CAUSAL without MANY; NIBBLE
with K_ZP nonzero or K_LO zero; K_CHAN equal to V_CHAN; a reserved OUT_FMT;
each reserved bit group; KL_TOKENS or KL_HEADS without KL_EN; WORK, PARAM,
Q, O or O_STRIDE misaligned; the work area, Q, O or PARAM outside the
scratchpad (the work area also where it would fit without the eight bytes
after each K buffer row); IMP_EN before the tables were cleared; a slot
COUNT above T; MANY with KL_TOKENS and Q_POS0 + NQ above COUNT; the MANY
work area outside the scratchpad, also by the regions of NIBBLE or IMP_EN
alone; with NIBBLE, H*T' above 65535, in the macrocell) completes with
DESC_ERR and one DESC event (opcode and queue slot) in the cycle of the
completion, with no sub-command and no scratchpad write; a missing EXP2
or RECIP region completes with FTAB and its event; a poisoned slot header
or parameter word with POISON and the word's byte address. A legal
command after them must pass, and so must MANY commands with NIBBLE, with
IMP_EN and with both, each expanded as the MANY model expects."""

import pyuvm

from attn_base_test import AttnBaseTest
from attn_seq_model import AttnPlan, make_plan
from model import nh_desc as D

SEED_ATTN_SEQ_DESC_ERRORS = 0xA814


def _set(desc, word, rng, value):
    w = D.words_of(desc)
    lo, width = D.field_bits(rng)
    w[word] = (w[word] & ~(((1 << width) - 1) << lo)) | (value << lo)
    return D.raw(w)


@pyuvm.test()
class TestAttnSeqDescErrors(AttnBaseTest):
    """Each descriptor error, FTAB and POISON."""

    SEED = SEED_ATTN_SEQ_DESC_ERRORS
    CYCLE_LIMIT = 100_000

    async def body(self):
        p = self.p
        top = p.spad_bytes
        base = dict(h=2, d=16, t=20)
        ok = self.attn_desc(**base)
        fw = D.ATTN_FLAGS_WORD
        # A work area that would fit without the eight bytes after each K
        # buffer row (2*RC*EK) but not with them (2*RC*KS, KS = EK + 8).
        plan = AttnPlan(p, ok, param=self.param_record())
        size = plan.work_end - plan.work
        short = size - 2 * plan.rc * (plan.ks - plan.ek)
        tight = (top - short) // 64 * 64
        cases = [
            ("H 0", self.attn_desc(h=0, d=16, t=20), {}),
            ("H above MAX_HEADS", self.attn_desc(h=p.max_heads + 1, d=16, t=20), {}),
            ("D 48", self.attn_desc(h=2, d=48, t=20), {}),
            ("D 8", self.attn_desc(h=2, d=8, t=20), {}),
            ("T 0", self.attn_desc(h=2, d=16, t=0), {}),
            ("T above MAX_TOKENS", self.attn_desc(h=2, d=16, t=p.max_tokens + 1), {}),
            ("NQ 0", self.attn_desc(nq=0, **base), {}),
            ("NQ 2 without MANY", self.attn_desc(nq=2, **base), {}),
            ("CAUSAL without MANY", self.attn_desc(causal=True, **base), {}),
            ("NIBBLE with K_ZP", self.attn_desc(nibble=True, **base),
             dict(param=self.param_record(k_zp=3))),
            ("NIBBLE with K_LO zero", self.attn_desc(nibble=True, k_lo=0, **base), {}),
            ("K_CHAN equal to V_CHAN", self.attn_desc(k_chan=2, v_chan=2, **base), {}),
            ("OUT_FMT 1", self.attn_desc(out_fmt=1, **base), {}),
            ("OUT_FMT 3", self.attn_desc(out_fmt=3, **base), {}),
            ("w2 bit 7", _set(ok, fw, 7, 1), {}),
            ("w2 bit 12", _set(ok, fw, 12, 1), {}),
            ("w2 bit 31", _set(ok, fw, 31, 1), {}),
            ("w11 bit 24", _set(ok, D.ATTN_ADDR_HI_WORD, 24, 1), {}),
            ("w15 nonzero", _set(ok, 15, (31, 0), 0x100), {}),
            ("KL_TOKENS without KL_EN", _set(ok, 1, D.HDR_KL_TOKENS, 1), {}),
            ("KL_HEADS without KL_EN", _set(ok, 1, D.HDR_KL_HEADS, 1), {}),
            ("WORK not 64-byte aligned", _set(ok, D.ATTN_WORK_WORD, (31, 0),
                                              D.words_of(ok)[D.ATTN_WORK_WORD] + 8), {}),
            ("PARAM not 8-byte aligned", _set(ok, D.ATTN_PARAM_WORD, (31, 0), 0x44), {}),
            ("Q not 8-byte aligned", _set(ok, D.ATTN_Q_WORD, (31, 0), 0x84), {}),
            ("O not 8-byte aligned", _set(ok, D.ATTN_O_WORD, (31, 0),
                                          D.words_of(ok)[D.ATTN_O_WORD] + 4), {}),
            ("O_STRIDE not 8-byte aligned", _set(ok, D.ATTN_O_STRIDE_WORD, (31, 0), 0x44), {}),
            ("work area outside", _set(ok, D.ATTN_WORK_WORD, (31, 0), top - 64), {}),
            ("work area outside by the K row padding",
             _set(ok, D.ATTN_WORK_WORD, (31, 0), tight), {}),
            ("Q outside", _set(ok, D.ATTN_Q_WORD, (31, 0), top - 8), {}),
            ("O outside", _set(ok, D.ATTN_O_WORD, (31, 0), top - 8), {}),
            ("PARAM outside", _set(ok, D.ATTN_PARAM_WORD, (31, 0), top - 8), {}),
            ("IMP_EN before IMP_CLEAR", self.attn_desc(imp=True, **base), dict(imp_cleared=0)),
            ("COUNT above T", self.attn_desc(slot=0, kl_tokens=True, **base),
             dict(slot_count=base["t"] + 1)),
            ("MANY, Q_POS0 + NQ above COUNT",
             self.attn_desc(many=True, nq=3, q_pos0=3, slot=0, kl_tokens=True, **base),
             dict(slot_count=5)),
            ("MANY work area outside", _set(self.attn_desc(many=True, nq=2, **base),
                                            D.ATTN_WORK_WORD, (31, 0), top - 64), {}),
        ]
        # MANY with NIBBLE and with IMP_EN: the work area inside the
        # scratchpad without the regions they add (the decode PV records,
        # the low-plane and low-score buffers; the delta buffer) but not
        # with them.
        for name, kw in (("MANY NIBBLE work area outside by its low-plane regions",
                          dict(nibble=True)),
                         ("MANY IMP_EN work area outside by the delta buffer", dict(imp=True))):
            desc = self.attn_desc(many=True, nq=2, **kw, **base)
            mp = make_plan(p, desc, param=self.param_record())
            plain = mp.rec_pv + 16 * mp.d - mp.work
            work = (top - plain) // 64 * 64
            assert work + (mp.work_end - mp.work) > top, name
            cases.append((name, _set(desc, D.ATTN_WORK_WORD, (31, 0), work), {}))
        # NIBBLE with H * T' above 65535 (the K of a row's PVR): reachable
        # only with the macrocell's 16 heads and 4,096 tokens, whose work
        # area is outside the scratchpad as well.
        if p.max_heads * p.max_tokens > 65535:
            cases.append(("MANY NIBBLE with H * T' above 65535",
                          self.attn_desc(h=p.max_heads, d=16, t=p.max_tokens, many=True, nq=2,
                                         nibble=True), {}))
        job = 0x21
        for name, desc, kw in cases:
            tag = int(self.rng.integers(0, 16))
            desc = _set(desc, 0, D.HDR_JOB, job)
            info = D.OP_ATTN | (tag << 8)
            await self.run_attn(desc, tag=tag, expect=D.ST_DESC_ERR,
                                expect_event=(D.FLT_DESC, info), what=name, **kw)
            self.cover["desc"] += 1
        # FTAB: the EXP2 and RECIP regions are needed.
        for loaded in (0b1110, 0b1101, 0b0000, 0b1100):
            tag = int(self.rng.integers(0, 16))
            missing = 0b0011 & ~loaded
            info = missing | (D.OP_ATTN << 8) | (tag << 16)
            await self.run_attn(_set(ok, 0, D.HDR_JOB, job), tag=tag, expect=D.ST_FTAB,
                                expect_event=(D.FLT_FTAB, info), ftab=loaded,
                                what=f"FTAB loaded {loaded:#06b}")
        # POISON: the slot header and each parameter word.
        param = D.words_of(ok)[D.ATTN_PARAM_WORD]
        kdesc = self.attn_desc(slot=1, kl_tokens=True, **base)
        for name, desc, addr, kw in (
                ("poisoned slot header", kdesc, self.slot_addr(1), dict(slot_count=5)),
                ("poisoned SCALE word", ok, param, {}),
                ("poisoned OUT_SCALE word", ok, param + 8, {})):
            await self.run_attn(_set(desc, 0, D.HDR_JOB, job), expect=D.ST_POISON,
                                expect_event=(D.FLT_POISON, addr), poison={addr // 8},
                                what=name, **kw)
        self.bench.spad.poisoned = set()
        await self.run_ok(self.attn_desc(**base), "legal command after the errors")
        # MANY with NIBBLE and MANY with IMP_EN are built: accepted and
        # expanded (every sub-command against the MANY model), OK.
        nq = 2 * p.array_rows - 1
        await self.run_ok(self.many_desc(nq=nq, nibble=True, job=job, **base), "MANY with NIBBLE",
                          param=self.param_record(), flags={0: 0b1, 3: 0b10})
        await self.run_ok(self.many_desc(nq=nq, imp=True, job=job, **base), "MANY with IMP_EN")
        await self.run_ok(self.many_desc(nq=nq, nibble=True, imp=True, causal=True, job=job,
                                         **base), "MANY with NIBBLE and IMP_EN",
                          flags={1: 1 << (p.array_rows - 1), 2: 0b11})
