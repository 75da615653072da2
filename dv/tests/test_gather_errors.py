"""Descriptor errors of gather and scatter.

DESC at log severity: each job
writes a keep-list slot, then runs one illegal gather or scatter between
the commands of a copy job; its record carries DESC_ERR and the copy lands.
Cases: a listed index equal to ROWS (the last entry) and far above it,
indices not strictly ascending, a scatter with an index at ROWS, GATHER on
a write, SCATTER on a read, both flags, GATHER without KL_TOKENS, KL_TOKENS
without KL_EN, GATHER with halo, KL_TOKENS on a plain read, COUNT above
ROWS, KL_HEADS with 17 planes. For the index errors the read bursts of the
gather are checked: no burst reads the row at or above ROWS. The memory
image is compared with the model (rows before the failing index may or may
not have moved: the model leaves them undetermined).
"""

import pyuvm

from env.nh_select_test import NhSelectTest
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_GATHER_ERR = 0x6E44
ROWS = 12
ROW_BYTES = 24
MEM_RS = 40


@pyuvm.test()
class TestGatherErrors(NhSelectTest):
    """Illegal gathers and scatters: DESC_ERR, nothing read past ROWS."""

    SEED = SEED_GATHER_ERR
    CYCLE_LIMIT = 300_000

    def cases(self, job, mem):
        g = dict(chan=1, dir="rd", mem=mem, spad=0x200, row_bytes=ROW_BYTES, rows=ROWS,
                 mem_rs=MEM_RS, spad_rs=ROW_BYTES)
        s = dict(g, dir="wr")
        kl = dict(kl=0, kl_tokens=True)
        return [
            ("index at ROWS", [0, 4, ROWS], D.dma(job, **g, gather=True, **kl)),
            ("index far above ROWS", [1, 900], D.dma(job, **g, gather=True, **kl)),
            ("indices not ascending", [2, 5, 5, 7], D.dma(job, **g, gather=True, **kl)),
            ("indices descending", [6, 3], D.dma(job, **g, gather=True, **kl)),
            ("scatter index at ROWS", [3, ROWS], D.dma(job, **s, scatter=True, **kl)),
            ("GATHER on a write", [1], D.dma(job, **s, gather=True, **kl)),
            ("SCATTER on a read", [1], D.dma(job, **g, scatter=True, **kl)),
            ("GATHER and SCATTER", [1], D.dma(job, **s, gather=True, scatter=True, **kl)),
            ("GATHER without KL_TOKENS", [1], D.dma(job, **g, gather=True, kl=0)),
            ("KL_TOKENS without KL_EN", [1], D.dma(job, **g, gather=True, kl_tokens=True)),
            ("GATHER with halo", [1], D.dma(job, **g, pad=(0, 0, 1, 0), gather=True, **kl)),
            ("KL_TOKENS on a plain read", [1], D.dma(job, **g, **kl)),
            ("COUNT above ROWS", list(range(ROWS + 1)), D.dma(job, **g, gather=True, **kl)),
            ("KL_HEADS with 17 planes", [1], D.dma(job, **dict(g, spad_rs=0), planes=17,
                                                   kl=0, kl_heads=True)),
        ]

    async def body(self):
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        beat = self.cfg.beat_bytes
        mem = self.builder.put(self.fill_random(ROWS * MEM_RS + 64 * MEM_RS))
        names = [c[0] for c in self.cases(0, mem)]
        for n, name in enumerate(names):
            job = 0xB0 + n
            _, indices, bad = self.cases(job, mem)[n]
            copy, _, _ = self.copy_job(job, 2 * beat)
            rec = self.builder.records[-1][0]
            descs = (copy[:1] + [self.bytes_in(job, 0, D.keep_slot(indices, 1),
                                               self.slot_addr(0)), D.fence(job), bad]
                     + copy[1:])
            first = len(self.mem.rd_log)
            await self.submit(0, descs)
            _, state = await self.wait_ring(0)
            await self.wait_quiet(16)
            self.sb.expect(state != D.RING_ST_HALTED, f"{name}: the job halted ring 0")
            self.model.run()
            self.check_record(rec, job, D.ST_DESC_ERR)
            limit = mem + ROWS * MEM_RS
            late = [b for b in self.mem.rd_log[first:]
                    if limit - limit % beat <= b["addr"] < mem + 64 * MEM_RS
                    and b["addr"] + b["beats"] * beat > limit]
            self.sb.expect(not late, f"{name}: {len(late)} read bursts at or past row ROWS, "
                           f"first at {late[0]['addr']:#x}" if late else "")
        self.check_all("memory after the gather errors")
