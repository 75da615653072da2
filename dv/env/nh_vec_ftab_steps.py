"""Steps shared by the function-table tests: an EXP with no region loaded,
FTAB_LOAD descriptor errors, partial loads against the regions each OP
needs, and a full load (the test modules describe the checks)."""

import numpy as np

from env.nh_vec_test import NhVecTest, image_words
from model import nh_desc as D
from model import nh_vec as V

COLS = 16
ROWS = 2


class NhVecFtabSteps(NhVecTest):
    """The steps of the function-table tests (see the test modules)."""

    CYCLE_LIMIT = 300_000
    RING_SIZES = (64, 16)

    def vec_status(self, op):
        """Status of a legal VEC whose regions are loaded: OK when the
        model's configuration builds ``op``, NO_ENGINE otherwise."""
        built = self.model.cfg.vec_op_built(V.OP_NAMES[op])
        return D.ST_OK if built else D.ST_NO_ENGINE

    def functions(self, job, a, c0, ops):
        """One VEC per OP over A (FP32, ROWS x COLS), outputs from ``c0``."""
        descs = []
        for i, op in enumerate(ops):
            descs.append(V.vec(job, op, ROWS, COLS, a, 4 * COLS, c0 + i * 4 * COLS * ROWS,
                               4 * COLS, p=0x1000, scale=float(np.float32(1.0 / COLS)),
                               bias=1e-5))
        return descs

    async def body(self):
        x = np.abs(self.fp32_values((ROWS, COLS))) + np.float32(0.1)
        a = 0x0
        table = 0x800
        out = 0x1800
        gb = self.fp32_values((COLS, 2), spread=1)
        # Part one: EXP with no region loaded.
        job = 1
        body = [self.load(job, x.tobytes(), a), D.fence(job)]
        body += self.functions(job, a, out, ["exp"])
        body.append(self.store(job, out, 4 * COLS * ROWS, fence=True)[0])
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        await self.wait_ring(0)
        await self.wait_quiet()
        self.check_memory("memory after EXP with no region loaded")
        await self.check_fault_record("fault record of the FTAB fault")
        await self.check_ring_regs()
        ev = [e for e in self.model.faults.events if e.src == D.FLT_FTAB]
        self.sb.expect(len(ev) == 1 and ev[0].info == 1 | (D.VOP_EXP << 8),
                       f"model FTAB events {ev}")
        if self.model.rings[0].state == D.RING_ST_HALTED:
            await self.clear_faults()
            await self.restart_ring(0)
        self.model.run()

        # Part two: DESC and FTAB log only; errors and partial loads.
        sev0 = D.SEV0_RESET & ~(0x3 << (2 * D.FLT_DESC)) & ~(0x3 << (2 * D.FLT_FTAB))
        sev0 |= (D.SEV_LOG << (2 * D.FLT_DESC)) | (D.SEV_LOG << (2 * D.FLT_FTAB))
        await self.reg_wr(D.REG_FLT_SEV0, sev0)
        job = 2
        words = image_words()
        body = [self.load(job, x.tobytes(), a), self.load(job, gb.tobytes(), 0x1000),
                D.fence(job)]
        body.append(V.ftab_load(job, 0, table))
        bad = D.words_of(V.ftab_load(job, 0x2, table))
        bad[D.FTL_CTRL_WORD] |= 1 << D.FTL_CTRL_RSVD_LSB
        body.append(D.raw(bad))
        body.append(V.ftab_load(job, 0x2, table + 4))
        body += self.table_load(job, table, regions=0x2, words=words)
        ops = ["recip", "cvt", "exp", "softmax", "gelu", "silu", "rsqrt", "layernorm"]
        body += self.functions(job, a, out, ops)
        # A second image address: the DMA of the second image may run while
        # the first FTAB_LOAD still reads the first one.
        body += self.table_load(job, table + 0x400, regions=0xC, words=words)
        second = ["rsqrt", "layernorm"]
        body += self.functions(job, a, out + len(ops) * 4 * COLS * ROWS, second)
        nbytes = (len(ops) + 2) * 4 * COLS * ROWS
        body.append(self.store(job, out, nbytes, fence=True)[0])
        await self.run_job(job, body, "memory after partial loads", status=D.ST_DESC_ERR)
        statuses = [e.status for e in self.model.log if e.op in ("VEC", "FTAB_LOAD")][-15:]
        expect = ([D.ST_DESC_ERR] * 3 + [D.ST_OK] + [self.vec_status(op) for op in ops[:2]]
                  + [D.ST_FTAB] * 6 + [D.ST_OK] + [self.vec_status(op) for op in second])
        self.sb.expect(statuses == expect, f"model statuses {statuses}, expected {expect}")
        for src in (D.FLT_DESC, D.FLT_FTAB):
            count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * src)
            exp_count = self.model.reg_read(D.REG_FLT_COUNT0 + 4 * src)
            self.sb.expect(count == exp_count, f"fault count of source {src}: {count}, model "
                           f"{exp_count}")

        # Part three: all regions, every function.
        job = 3
        body = self.table_load(job, table)
        every = ["exp", "gelu", "silu", "recip", "rsqrt", "softmax", "layernorm"]
        body += self.functions(job, a, out, every)
        body.append(self.store(job, out, 7 * 4 * COLS * ROWS, fence=True)[0])
        await self.run_job(job, body, "memory after a full load")
        statuses = [e.status for e in self.model.log if e.op in ("VEC", "FTAB_LOAD")][-8:]
        expect = [D.ST_OK] + [self.vec_status(op) for op in every]
        self.sb.expect(statuses == expect, f"model statuses after a full load {statuses}, "
                       f"expected {expect}")
