"""FP8 matmul cycles (macrocell): 256x256x256 with operands resident.

FP8 commands run at the BF16 rate (256 MACs per cycle in the macrocell: the
PE pair's shared FP32 product former and adder) with half the operand words
of the BF16 command (eight FP8 elements per 64-bit word). So the bound here
is the BF16 matmul's for the same shape and measure, read from the BF16
target test's own constants (its INT8 target times the MAC ratio: 76,000
cycles, 65,536 ideal). For each format (E4M3, E5M2): a first job loads A
[M][K] and B [N][K] as FP8 and the parameter records into the scratchpad;
the second job holds only the MATMUL (FP32 bias and scale, BF16 output to
the scratchpad); a read-only monitor of the ARRAY issue port and completion
gives the cycles from issue to completion, which must not exceed the
bound. A third job writes C back: the memory image is checked against the
model bit for bit and the result against float64 NumPy within the bound
of the even/odd order.
"""

import ast
from pathlib import Path

import pyuvm

from env.nh_fp8_array_case import NhFp8ArrayCase
from env.nh_fp_test import NhFpTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIG = "macrocell"
TIMEOUT_S = 3600
SEED_FP8_RATE = 0xF838
BF16_TARGET_TEST = Path(__file__).resolve().parent / "test_bf16_matmul_target.py"


def bf16_limit():
    """The BF16 target test's limit: INT8_TARGET_CYCLES * MAC_RATIO, from
    the module-level constants of that file (a missing one is an error)."""
    consts = {}
    for node in ast.parse(BF16_TARGET_TEST.read_text()).body:
        if isinstance(node, ast.Assign) and len(node.targets) == 1:
            name = getattr(node.targets[0], "id", None)
            if name in ("INT8_TARGET_CYCLES", "MAC_RATIO"):
                consts[name] = ast.literal_eval(node.value)
    return consts["INT8_TARGET_CYCLES"] * consts["MAC_RATIO"]


@pyuvm.test()
class TestFp8MatmulRate(NhFpTest):
    """FP8 256x256x256, operands resident: within the BF16 bound."""

    SEED = SEED_FP8_RATE
    CYCLE_LIMIT = 1_000_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet()

    async def body(self):
        limit = bf16_limit()
        job = 1
        for fmt in ("e4m3", "e5m2"):
            p = NhFp8ArrayCase.fp8_params("matmul", self.rng, self.cfg, fmt, m=256, n=256,
                                          k=256, a_kmajor=False, b_kmajor=False,
                                          out_fmt="bf16", bias=True, clip=None, specials=0)
            case = NhFp8ArrayCase("matmul", self.rng, p)
            case.place(self.builder, 0, self.cfg.spad_bytes)
            loads = case.descriptors(job)[:len(case.loads)]
            d1, r1 = self.builder.job(job, loads)
            d2, r2 = self.builder.job(job + 1, [case.array_descriptor(job + 1)])
            d3, r3 = self.builder.job(job + 2, [case.descriptors(job + 2)[-1]])
            await self.submit(0, d1)
            await self.wait_ring(0)
            mon = self.start_monitor()
            await self.submit(0, d2)
            await self.wait_ring(0)
            mon.stop()
            self.sb.expect(len(mon.commands) == 1, f"{fmt}: {len(mon.commands)} ARRAY commands "
                           "seen")
            cmd = mon.commands[0] if mon.commands else None
            cycles = None
            if cmd is not None and cmd.cpl is not None:
                cycles = cmd.cpl - cmd.issue
            await self.submit(0, d3)
            await self.wait_ring(0)
            await self.wait_quiet()
            print(f"FP8 MATMUL RATE: {fmt} 256x256x256 issue to completion {cycles} cycles "
                  f"(limit {limit}, the BF16 target test's bound; ideal 65536)")
            self.logger.info(f"FP8 {fmt} matmul 256x256x256: {cycles} cycles; "
                             f"{cmd.describe() if cmd else ''}")
            self.sb.expect(cycles is not None,
                           f"{fmt}: the MATMUL's issue and completion were not seen")
            self.sb.expect(cycles is not None and cycles <= limit,
                           f"FP8 {fmt} matmul took {cycles} cycles, limit {limit}")
            for rec_addr, j in ((r1, job), (r2, job + 1), (r3, job + 2)):
                self.check_record(rec_addr, j, D.ST_OK)
            self.check_memory(f"memory after the FP8 {fmt} matmul")
            self.check_fp_case(job + 2, case, onnx=False)
            job += 3
