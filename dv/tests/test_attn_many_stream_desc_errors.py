"""Descriptor errors of MANY with KV_STREAM (attention sequencer page,
"Descriptor" and "Streamed keys and values (KV_STREAM)"), against the
model.

DESC faults log only. Each job brings Q, the parameter record and a random
fill of O in, runs one ATTN and copies O out; a bad ATTN completes with
DESC_ERR before any sub-command, so O keeps its fill and no K or V byte is
read. The bad commands: KV_STREAM without MANY (a single-query command),
KV_STREAM with NIBBLE and with IMP_EN (not built in the streamed form; the
IMP_EN job clears the tables first), word 2 bit 13 and bit 7 set beside
KV_STREAM (reserved), and a streamed work area that ends 64 bytes past the
scratchpad (WORK plus the streamed size ``W_s``). Then the legal
boundary: the same command with its work area ending at the scratchpad's
last byte runs and its O matches the model, and a streamed command whose
head mask keeps no head completes OK with nothing read or written.
Checked: each record's status,
the DESC fault count against the model's, the memory image (O copies)
and the K and V read bytes (none for a bad command, the traffic formula's
for the legal one).
"""

import pyuvm

from env.nh_attn_many_test import NhAttnManyTest
from model import nh_attn_model as am
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_ATTN_MANY_STREAM_DESC = 0xDE5B
TOKENS = 24


def flags(desc, set_bits=0, clear_bits=0):
    """The ATTN descriptor with word 2 bits set and cleared."""
    w = D.words_of(desc)
    w[D.ATTN_FLAGS_WORD] = (w[D.ATTN_FLAGS_WORD] | set_bits) & ~clear_bits
    return D.raw(w)


@pyuvm.test()
class TestAttnManyStreamDescErrors(NhAttnManyTest):
    """KV_STREAM descriptor errors and the work-area bound."""

    SEED = SEED_ATTN_MANY_STREAM_DESC
    CYCLE_LIMIT = 600_000
    ATTN_MANY = True

    def case(self, nq=None, **kw):
        cfg = self.cfg
        c = self.random_many_case(cfg.max_heads, 16, TOKENS, nq or cfg.array_rows + 1, **kw)
        # Placed with the resident MANY work area (the larger one), so that
        # the command also runs without KV_STREAM.
        self.place_many(c)
        c.kv_stream = True
        return c

    async def one(self, job, c, attn, what, expect=D.ST_DESC_ERR, pre=(), reads=True):
        body = list(pre) + self.many_descs(job, c, slot=0)
        body[-1] = attn
        body += self.many_outputs_out(job, c)
        first_rd = len(self.mem.rd_log)
        await self.run_attn_job(job, body, what, expect=expect)
        self.logger.info(f"job {job:#x}: {what}, expected status {expect}")
        if reads:
            return self.check_reads(c, first_rd, what, ok=expect == D.ST_OK)
        return None

    async def body(self):
        await self.load_table()
        await self.log_desc()
        job = 0x30
        # A single-query command: legal without KV_STREAM (run first), a
        # descriptor error with it.
        one = self.case(nq=1)
        single = flags(self.many_attn(job, one), clear_bits=1 << D.ATTN_MANY)
        await self.one(job, one, flags(single, clear_bits=1 << D.ATTN_KV_STREAM),
                       "the single-query command without KV_STREAM", expect=D.ST_OK,
                       reads=False)
        job += 1
        await self.one(job, one, single, "KV_STREAM without MANY")
        job += 1
        c = self.case()
        streamed = self.many_attn(job, c)
        for name, bit in (("KV_STREAM with word 2 bit 13", 13), ("KV_STREAM with word 2 bit 7",
                                                                 7)):
            await self.one(job, c, flags(streamed, set_bits=1 << bit), name)
            job += 1
        nib = self.case(nibble=True)
        imp = self.case(imp=True)
        nib.l_thr = self.threshold(nib, "some")
        await self.one(job, nib, self.many_attn(job, nib), "KV_STREAM with NIBBLE")
        job += 1
        await self.one(job, imp, self.many_attn(job, imp), "KV_STREAM with IMP_EN",
                       pre=[D.imp_clear(job, imp.t, imp.h, 0)])
        job += 1
        # The work-area bound with the streamed size: W_s from WORK must end
        # at or below the scratchpad's end (Q, O and PARAM stay where
        # place_many put them, below).
        spad = self.cfg.spad_bytes
        w_s = am.work_bytes(c.fields(), self.model.cfg, c.kept_tokens)
        top = (spad - w_s) // 64 * 64
        c.work = top + 64
        await self.one(job, c, self.many_attn(job, c), f"streamed work area to {top + 64 + w_s}"
                       f" (scratchpad {spad})")
        job += 1
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        exp_count = self.model.reg_read(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        self.sb.expect(count == exp_count and exp_count >= 6,
                       f"DESC fault count {count}, model {exp_count} (six bad commands)")
        c.work = top
        got = await self.one(job, c, self.many_attn(job, c), f"streamed work area to {top + w_s}",
                             expect=D.ST_OK)
        self.sb.expect(got["K"][0] > 0 and got["V"][0] > 0,
                       f"the legal command read K {got['K']} and V {got['V']}")
        job += 1
        # No kept head: no pair, nothing read or written, OK.
        none = self.case(head_mask=0)
        got = await self.one(job, none, self.many_attn(job, none), "KV_STREAM with no kept head",
                             expect=D.ST_OK)
        self.sb.expect(got["K"][0] == 0 and got["V"][0] == 0,
                       f"no kept head: K {got['K']} and V {got['V']} read")
        await self.check_ring_regs()
