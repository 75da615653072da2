"""Matmul target (macrocell): INT8 256x256x256 with operands resident.

A first job loads A [M][K], B [N][K] and the per-channel parameter records
into the scratchpad. The second job holds only the MATMUL, with per-channel
requantized INT8 output to the scratchpad. A read-only monitor of the ARRAY
issue port and completion gives the cycles from the command's issue
(``cmd_valid`` rising) to its completion (``array_cpl_valid``), which must
be at most 38,000 (32,768 ideal); the ARRAY engine's busy-cycle counter
(PERF_BUSY of ARRAY) must meet the target too, and the completion record's
cycle count and the empty k-step cycles at the array edge are printed. A
third job writes C back; the memory image is checked against the model and
the result against onnxruntime's MatMulInteger and the requantization
formula.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_array_test import NhArrayTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIG = "macrocell"
SEED_MATMUL_TARGET = 0x3800
TARGET_CYCLES = 38_000


@pyuvm.test()
class TestMatmulTarget(NhArrayTest):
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
        mon = self.start_monitor()
        await self.submit(0, d2)
        await self.wait_ring(0)
        mon.stop()
        busy = await self.regs.rd(D.REG_PERF_BUSY0 + 4 * D.ENG_ARRAY)
        self.sb.expect(len(mon.commands) == 1, f"{len(mon.commands)} ARRAY commands seen")
        cmd = mon.commands[0] if mon.commands else None
        cycles = None
        if cmd is not None and cmd.cpl is not None:
            cycles = cmd.cpl - cmd.issue
            self.check_command_shape(cmd, case, "matmul target")
        await self.submit(0, d3)
        await self.wait_ring(0)
        await self.wait_quiet()
        rec = self.mem.read_bytes(r2, D.REC_BYTES)
        rec_cycles = int.from_bytes(rec[8:16], "little")
        bubbles = cmd.bubbles if cmd is not None else None
        print(f"MATMUL TARGET: INT8 256x256x256 issue to completion {cycles} cycles "
              f"(target {TARGET_CYCLES}, ideal 32768); PERF_BUSY {busy} cycles; job record "
              f"{rec_cycles} cycles; {bubbles} empty k-step cycles")
        self.logger.info(f"matmul 256x256x256: {cycles} cycles, busy {busy}, record "
                         f"{rec_cycles} cycles; {cmd.describe() if cmd else ''}")
        self.sb.expect(cycles is not None, "the MATMUL's issue and completion were not seen")
        self.sb.expect(cycles is not None and cycles <= TARGET_CYCLES,
                       f"matmul took {cycles} cycles, target {TARGET_CYCLES}")
        self.sb.expect(busy > 0, "ARRAY busy-cycle counter did not count")
        self.sb.expect(busy <= TARGET_CYCLES, f"PERF_BUSY {busy} cycles, target {TARGET_CYCLES}")
        self.sb.expect(rec_cycles >= busy, f"record cycle count {rec_cycles} below busy {busy}")
        for rec_addr, job in ((r1, 1), (r2, 2), (r3, 3)):
            self.check_record(rec_addr, job, D.ST_OK)
        self.check_memory()
        self.check_case_onnx(3, case)
