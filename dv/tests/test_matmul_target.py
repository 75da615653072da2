"""Matmul target (macrocell): INT8 256x256x256 with operands resident.

A first job loads A [M][K], B [N][K] and the per-channel parameter records
into the scratchpad. The second job holds only the MATMUL, with per-channel
requantized INT8 output to the scratchpad; the ARRAY engine's busy-cycle
counter (PERF_BUSY of ARRAY: accepted to completed) gives the cycles from
issue to completion, which must be at most 38,000 (32,768 ideal); the
completion record's cycle count of that job is printed too. A third job
writes C back, and the memory image is checked against the model.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIG = "macrocell"
SEED_MATMUL_TARGET = 0x3800
TARGET_CYCLES = 38_000


@pyuvm.test()
class TestMatmulTarget(NhBaseTest):
    """INT8 256x256x256, operands resident: at most 38,000 cycles."""

    SEED = SEED_MATMUL_TARGET
    CYCLE_LIMIT = 400_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet()

    async def body(self):
        p = NhArrayCase.random_params("matmul", self.rng, self.cfg)
        p.update(m=256, n=256, k=256, a_kmajor=False, b_kmajor=False, out_fmt="int8",
                 clip=None, bias=True)
        case = NhArrayCase("matmul", self.rng, p)
        case.place(self.builder, 0, self.cfg.spad_bytes)
        loads = case.descriptors(1)[:len(case.loads)]
        d1, r1 = self.builder.job(1, loads)
        d2, r2 = self.builder.job(2, [case.array_descriptor(2)])
        d3, r3 = self.builder.job(3, [case.descriptors(3)[-1]])
        await self.submit(0, d1)
        await self.wait_ring(0)
        await self.regs.wr(D.REG_PERF_CTRL, 0x1)
        await self.submit(0, d2)
        await self.wait_ring(0)
        busy = await self.regs.rd(D.REG_PERF_BUSY0 + 4 * D.ENG_ARRAY)
        await self.submit(0, d3)
        await self.wait_ring(0)
        await self.wait_quiet()
        rec = self.mem.read_bytes(r2, D.REC_BYTES)
        rec_cycles = int.from_bytes(rec[8:16], "little")
        print(f"MATMUL TARGET: INT8 256x256x256 issue to completion {busy} cycles "
              f"(target {TARGET_CYCLES}, ideal 32768); job record {rec_cycles} cycles")
        self.logger.info(f"matmul 256x256x256: {busy} cycles, record {rec_cycles} cycles")
        self.sb.expect(busy > 0, "ARRAY busy-cycle counter did not count")
        self.sb.expect(busy <= TARGET_CYCLES, f"matmul took {busy} cycles, target {TARGET_CYCLES}")
        self.sb.expect(rec_cycles >= busy, f"record cycle count {rec_cycles} below busy {busy}")
        for rec_addr, job in ((r1, 1), (r2, 2), (r3, 3)):
            self.check_record(rec_addr, job, D.ST_OK)
        self.check_memory()
