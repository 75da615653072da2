"""Descriptor errors of the attention sub-command extensions: the DMA
gather and scatter window and the MATMUL mode word.

Part one sets the DESC fault to log severity, so each job runs on: every
job has one bad descriptor, each breaking one rule of the formats,
followed by a valid copy; its completion record carries DESC_ERR, and the
output region of a bad MATMUL keeps its previous bytes. Checked against the
model: records, the DESC fault count and the memory image. DMA window rules:
WINDOW without GATHER or SCATTER (on a read and on a write), NUM zero, word
14 nonzero without WINDOW (plain and on a gather), word 15 nonzero with
WINDOW. Mode word rules: bit 4 without GROUPED, reserved bit 15, A_PLANE 3, GROUPED with
GROUP_K zero, GROUP_K without GROUPED, K other than N*GROUP_K, GROUPED with
A_KMAJOR, BF16 input, HM_N or HM_K, A_PLANE with a nonzero A_ZP or with
A_KMAJOR. Part two restores the default severity: a bad window and a bad
mode word each abort their job (ring halted, no record, the fault record
of the model).
"""

import pyuvm

from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_EXT_DESC = 0xDE5D

MM = dict(m=4, n=2, k=8, a_stride=8, b_stride=8, c_stride=8)
MODE_ERRORS = [
    ("mode word bit 4 (A_GKMAJOR) without GROUPED", dict(a_gkmajor=True)),
    ("mode word reserved bit 15", dict(mode_rsvd=0x40)),
    ("A_PLANE 3", dict(a_plane=3)),
    ("GROUPED with GROUP_K zero", dict(grouped=True, group_k=0)),
    ("GROUP_K without GROUPED", dict(group_k=4)),
    ("GROUPED with K not N*GROUP_K", dict(grouped=True, group_k=3)),
    ("GROUPED with A_KMAJOR", dict(grouped=True, group_k=4, a_kmajor=True)),
    ("GROUPED with BF16 input", dict(grouped=True, group_k=4, in_fmt=D.FMT_BF16,
                                     b_signed=False)),
    ("GROUPED with HM_N", dict(grouped=True, group_k=4, hm_n=True, head_n=4, kl_heads=True)),
    ("GROUPED with HM_K", dict(grouped=True, group_k=4, hm_k=True, head_k=8, kl_heads=True)),
    ("A_PLANE with A_ZP", dict(a_plane=1, a_zp=3)),
    ("A_PLANE with A_KMAJOR", dict(a_plane=2, a_kmajor=True)),
]


@pyuvm.test()
class TestExtDescErrors(NhSelectTest):
    """Window and mode-word descriptor errors with log and abort severities."""

    SEED = SEED_EXT_DESC
    CYCLE_LIMIT = 300_000
    RING_SIZES = (32, 16)

    def bad_descriptors(self, job, mem):
        """(name, descriptor) pairs, each illegal per the formats."""
        gather = dict(rows=4, mem_rs=8, spad_rs=8, kl=0, kl_tokens=True)

        def with_word(desc, word, value):
            words = D.words_of(desc)
            words[word] = value
            return D.raw(words)

        out = [
            ("WINDOW on a 3-D read", D.dma(job, 0, "rd", mem, 0xC00, 8, window=(0, 1))),
            ("WINDOW on a 3-D write", D.dma(job, 1, "wr", mem, 0xC00, 8, window=(0, 1))),
            ("WINDOW with NUM zero", D.dma(job, 0, "rd", mem, 0xC00, 8, gather=True,
                                           window=(1, 0), **gather)),
            ("word 14 without WINDOW", with_word(D.dma(job, 0, "rd", mem, 0xC00, 8),
                                                 D.DMA_WIN_WORD, 1 << 16)),
            ("gather with word 14 and no WINDOW",
             with_word(D.dma(job, 0, "rd", mem, 0xC00, 8, gather=True, **gather),
                       D.DMA_WIN_WORD, 1 | (2 << 16))),
            ("WINDOW with word 15", with_word(D.dma(job, 0, "rd", mem, 0xC00, 8, gather=True,
                                                    window=(0, 2), **gather), 15, 1)),
        ]
        for name, kw in MODE_ERRORS:
            kw = dict(kw)
            if kw.pop("kl_heads", False):
                kw.update(kl=1, kl_heads=True)
            out.append((name, D.matmul(job, 0x800, 0x900, 0xA00, 0xB00, **MM, **kw)))
        return out

    def setup_body(self, job):
        """Keep-list slots 0 (three tokens) and 1 (heads 0 and 1), operands
        and parameter records, a known output region: descriptors (away
        from the copy job's scratchpad bytes, below 0x210)."""
        recs = D.param_records([7, -9], [1 << 29, 1 << 29], [3, 3], [0, 0])
        return [self.bytes_in(job, 0, D.keep_slot([0, 1, 3]), self.slot_addr(0)),
                self.bytes_in(job, 1, D.keep_slot([], 0b11), self.slot_addr(1)),
                self.bytes_in(job, 2, self.fill_random(0x200), 0x800),
                self.bytes_in(job, 3, recs, 0xB00),
                self.bytes_in(job, 0, self.fill_random(0x40), 0xA00),
                D.fence(job)]

    async def body(self):
        mem = self.builder.put(self.fill_random(256))
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        jobs = []
        names = [name for name, _ in self.bad_descriptors(0, mem)]
        for i, name in enumerate(names):
            job = 0x50 + i
            bad = self.bad_descriptors(job, mem)[i][1]
            copy, _, _ = self.copy_job(job, 2 * self.cfg.beat_bytes)
            out, _ = self.spad_out(job, 2, 0xA00, 0x40, fence=True)
            descs = copy[:1] + self.setup_body(job) + [bad, out] + copy[1:]
            rec = self.builder.records[-1][0]
            await self.submit(0, descs)
            self.logger.info(f"job {job:#x}: {name}")
            await self.wait_ring(0)
            await self.wait_quiet(16)
            exp = next((r.status for r in self.model.records if r.addr == rec), None)
            self.sb.expect(exp == D.ST_DESC_ERR, f"'{name}': model status {exp}, the case "
                           "expects DESC_ERR")
            self.check_memory(f"memory after the job with '{name}'")
            jobs.append((name, job, rec))
        await self.wait_quiet()
        for name, job, rec in jobs:
            if not self.check_record(rec, job, D.ST_DESC_ERR):
                self.logger.error(f"case '{name}'")
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        exp_count = self.model.reg_read(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        self.sb.expect(count == exp_count, f"DESC fault count {count}, model {exp_count}")
        await self.check_ring_regs()

        # Part two: default severity, the bad descriptor aborts the job.
        await self.reg_wr(D.REG_FLT_SEV0, D.SEV0_RESET)
        await self.clear_faults()
        for i in (names.index("WINDOW with NUM zero"),
                  names.index("GROUPED with K not N*GROUP_K")):
            job = 0x70 + i
            bad = self.bad_descriptors(job, mem)[i][1]
            copy, _, _ = self.copy_job(job, 2 * self.cfg.beat_bytes)
            descs = copy[:1] + self.setup_body(job) + [bad] + copy[1:]
            await self.submit(0, descs)
            self.logger.info(f"job {job:#x} at abort severity: {names[i]}")
            _, state = await self.wait_ring(0)
            await self.wait_quiet(16)
            self.sb.expect(state == D.RING_ST_HALTED, f"'{names[i]}': ring state {state}, "
                           "the abort halts it")
            await self.check_ring_regs()
            await self.check_fault_record(f"fault record of '{names[i]}'")
            self.check_memory(f"memory after the aborted job with '{names[i]}'")
            await self.clear_faults()
            await self.restart_ring(0)
            self.model.run()
        self.check_memory("memory at the end")
