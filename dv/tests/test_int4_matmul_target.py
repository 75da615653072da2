"""INT4-weight matmul target (macrocell): 256x256x256 with operands resident.

As test_matmul_target, with INT4 weights (IN_FMT INT4): a first job loads
A [M][K] (INT8), B as 128 packed rows of 256 bytes (two output channels per
byte) and the per-channel parameter records into the scratchpad; the
second job holds only the MATMUL, with per-channel requantized INT8 output
to the scratchpad. A read-only monitor of the ARRAY issue port and
completion gives the cycles from the command's issue to its completion,
which must be at most 19,000 (16,384 ideal at 1,024 MACs per cycle); the
ARRAY engine's busy-cycle counter must meet the target too. A third job
writes C back; the memory image is checked against the model and the
result against onnxruntime's MatMulInteger on the weights widened to int8
and the requantization formula.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_array_test import NhArrayTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIG = "macrocell"
SEED_INT4_MATMUL_TARGET = 0x1900
TARGET_CYCLES = 19_000


@pyuvm.test()
class TestInt4MatmulTarget(NhArrayTest):
    """INT4-weight 256x256x256, operands resident: at most 19,000 cycles."""

    SEED = SEED_INT4_MATMUL_TARGET
    CYCLE_LIMIT = 300_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet()

    async def body(self):
        p = NhArrayCase.random_params("matmul", self.rng, self.cfg)
        p.update(m=256, n=256, k=256, a_kmajor=False, b_kmajor=False, out_fmt="int8",
                 clip=None, bias=True, in_fmt="int4")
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
            self.check_command_shape(cmd, case, "INT4 matmul target")
        await self.submit(0, d3)
        await self.wait_ring(0)
        await self.wait_quiet()
        rec = self.mem.read_bytes(r2, D.REC_BYTES)
        rec_cycles = int.from_bytes(rec[8:16], "little")
        bubbles = cmd.bubbles if cmd is not None else None
        print(f"INT4 MATMUL TARGET: INT4-weight 256x256x256 issue to completion {cycles} "
              f"cycles (target {TARGET_CYCLES}, ideal 16384); PERF_BUSY {busy} cycles; job "
              f"record {rec_cycles} cycles; {bubbles} empty k-step cycles")
        self.sb.expect(cycles is not None, "the MATMUL's issue and completion were not seen")
        self.sb.expect(cycles is not None and cycles <= TARGET_CYCLES,
                       f"INT4 matmul took {cycles} cycles, target {TARGET_CYCLES}")
        self.sb.expect(busy > 0, "ARRAY busy-cycle counter did not count")
        self.sb.expect(busy <= TARGET_CYCLES, f"PERF_BUSY {busy} cycles, target {TARGET_CYCLES}")
        self.sb.expect(rec_cycles >= busy, f"record cycle count {rec_cycles} below busy {busy}")
        for rec_addr, job in ((r1, 1), (r2, 2), (r3, 3)):
            self.check_record(rec_addr, job, D.ST_OK)
        self.check_memory()
        self.check_case_onnx(3, case)
