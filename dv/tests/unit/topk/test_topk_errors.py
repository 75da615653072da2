"""Descriptor checks of the SELECT engine: every error of the top-k
selector page ("Descriptor checks") completes DESC_ERR with one DESC event
whose info is the opcode in bits 7:0 and the command's queue slot in bits
11:8, and changes no table (the image stored afterwards equals the
model's). Also SELECT, IMP_STORE and IMP_ADD before any IMP_CLEAR of the
job (a JOB_BEGIN pulse after a clear makes the tables not cleared again),
IMP_LOAD of an image with a bad count, and a poisoned scratchpad word read
by IMP_LOAD and by IMP_ADD (POISON with the word's byte address)."""

import pyuvm

from model import nh_desc as D
from sel_base_test import SelBaseTest

SEED_TOPK_ERRORS = 0x7E44


@pyuvm.test()
class TestTopkErrors(SelBaseTest):
    """Illegal SELECT-class descriptors and poisoned words."""

    SEED = SEED_TOPK_ERRORS
    READY_PROB = 0.8

    async def bad(self, desc, what, status=D.ST_DESC_ERR, info=None):
        tag = int(self.rng.integers(0, 16))
        n_flt = len(self.port.faults)
        got, _, _ = await self.command(desc, tag)
        self.expect(got == status, f"{what}: status {got}, expected {status}")
        events = self.port.faults[n_flt:]
        src = D.FLT_DESC if status == D.ST_DESC_ERR else D.FLT_POISON
        if info is None:
            info = (desc[0]) | (tag << 8)
        self.expect([(e[1], e[3]) for e in events] == [(src, info)],
                    f"{what}: fault events {events}, expected one ({src}, {info:#x})")

    async def body(self):
        p, job = self.p, self.job
        await self.job_begin()
        await self.clear(8, 1)
        await self.job_begin()
        await self.bad(D.select(job, 0, 1), "SELECT before IMP_CLEAR")
        await self.bad(D.imp_add(job, 0, 0, 1), "IMP_ADD before IMP_CLEAR")
        await self.bad(D.imp_store(job, 0), "IMP_STORE before IMP_CLEAR")
        await self.clear(p.max_tokens, p.max_heads)
        sel = D.words_of(D.select(job, 0, 1))
        cases = [
            (D.select(job, 0, 0), "SELECT K = 0"),
            (D.select(job, None, 1), "SELECT without KL_EN"),
            (D.select(job, 0, 1, kl_tokens=True), "SELECT with KL_TOKENS"),
            (D.select(job, 0, 1, kl_heads=True), "SELECT with KL_HEADS"),
            (D.raw(sel[:2] + [sel[2] | 1 << 17]), "SELECT w2 bit 17"),
            (D.raw(sel[:3] + [1]), "SELECT w3 nonzero"),
            (D.imp_clear(job, 0, 1), "IMP_CLEAR T = 0"),
            (D.imp_clear(job, p.max_tokens + 1, 1), "IMP_CLEAR T above MAX_TOKENS"),
            (D.imp_clear(job, 1, 0), "IMP_CLEAR H = 0"),
            (D.imp_clear(job, 1, p.max_heads + 1), "IMP_CLEAR H above MAX_HEADS"),
            (D.imp_clear(job, 1, 1, kl=0), "IMP_CLEAR with KL_EN"),
            (D.imp_store(job, 4), "IMP_STORE unaligned"),
            (D.imp_load(job, 2), "IMP_LOAD unaligned"),
            (D.imp_add(job, 2, 0, 1), "IMP_ADD unaligned"),
            (D.imp_add(job, 0, p.max_tokens - 1, 2), "IMP_ADD past the token table"),
            (D.imp_add(job, 0, p.max_heads - 1, 2, src="heads"), "IMP_ADD past the heads"),
            (D.raw(D.words_of(D.imp_add(job, 0, 0, 1))[:5] + [1]), "IMP_ADD w5 nonzero"),
        ]
        for desc, what in cases:
            await self.bad(desc, what)
        img = bytearray(self.img_bytes)
        self.spad.write_bytes(self.img_addr, bytes(img))
        await self.bad(D.imp_load(job, self.img_addr), "IMP_LOAD of T = 0")
        await self.store_and_compare("after the descriptor errors")
        # Poisoned words.
        word = (self.vec_addr + 8) // 8
        self.spad.write_bytes(self.vec_addr, bytes(64))
        self.spad.poisoned.add(word)
        await self.bad(D.imp_add(job, self.vec_addr, 0, 8), "IMP_ADD of a poisoned word",
                       D.ST_POISON, 8 * word)
        self.spad.poisoned.clear()
        word = (self.img_addr + 24) // 8
        self.spad.write_bytes(self.img_addr, self.tables.image())
        self.spad.poisoned.add(word)
        await self.bad(D.imp_load(job, self.img_addr), "IMP_LOAD of a poisoned word",
                       D.ST_POISON, 8 * word)
        self.spad.poisoned.clear()

    async def store_and_compare(self, what):
        desc = D.imp_store(self.job, self.img_addr)
        self.model_exec(desc)
        await self.expect_ok(desc, f"IMP_STORE {what}")
        got = self.spad.read_bytes(self.img_addr, self.img_bytes)
        self.expect(got == self.tables.image(), f"IMP_STORE {what}: image differs")
