"""BF16 matmul cycles (macrocell): 256x256x256 with operands resident.

The array runs 256 BF16 MACs per cycle (pairs of PEs share one FP32
aligner and accumulator), half the INT8 rate, so the limit here is the
INT8 matmul target scaled by the MAC ratio: at most 2 x 38,000 = 76,000
cycles (65,536 ideal). This is the specification's target scaled, not a
separate target of the requirements; the test measures and prints the
figure beside the INT8 one of the matmul target test. A first job loads A
[M][K] and B [N][K] as BF16 and the parameter records into the scratchpad;
the second job holds only the MATMUL (FP32 bias and scale, BF16 output to
the scratchpad); a read-only monitor of the ARRAY issue port and
completion gives the cycles from issue to completion. A third job writes C
back: the memory image is checked against the model bit for bit and the
result against float64 NumPy within the bound of the even/odd order.
"""

import pyuvm

from env.nh_fp_array_case import NhFpArrayCase
from env.nh_fp_test import NhFpTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIG = "macrocell"
TIMEOUT_S = 3600
SEED_BF16_TARGET = 0xBF38
INT8_TARGET_CYCLES = 38_000
MAC_RATIO = 2  # INT8 MACs per BF16 MAC of the array
LIMIT_CYCLES = INT8_TARGET_CYCLES * MAC_RATIO


@pyuvm.test()
class TestBf16MatmulTarget(NhFpTest):
    """BF16 256x256x256, operands resident: at most 76,000 cycles."""

    SEED = SEED_BF16_TARGET
    CYCLE_LIMIT = 600_000
    INIT_LIMIT = 40_000

    def mem_config(self):
        return NhMemConfig.quiet()

    async def body(self):
        p = NhFpArrayCase.fp_params("matmul", self.rng, self.cfg, m=256, n=256, k=256,
                                    a_kmajor=False, b_kmajor=False, out_fmt="bf16",
                                    bias=True)
        case = NhFpArrayCase("matmul", self.rng, p)
        case.place(self.builder, 0, self.cfg.spad_bytes)
        loads = case.descriptors(1)[:len(case.loads)]
        d1, r1 = self.builder.job(1, loads)
        d2, r2 = self.builder.job(2, [case.array_descriptor(2)])
        d3, r3 = self.builder.job(3, [case.descriptors(3)[-1]])
        await self.submit(0, d1)
        await self.wait_ring(0)
        mon = self.start_monitor()
        await self.submit(0, d2)
        await self.wait_ring(0)
        mon.stop()
        self.sb.expect(len(mon.commands) == 1, f"{len(mon.commands)} ARRAY commands seen")
        cmd = mon.commands[0] if mon.commands else None
        cycles = None
        if cmd is not None and cmd.cpl is not None:
            cycles = cmd.cpl - cmd.issue
        await self.submit(0, d3)
        await self.wait_ring(0)
        await self.wait_quiet()
        print(f"BF16 MATMUL TARGET: BF16 256x256x256 issue to completion {cycles} cycles "
              f"(limit {LIMIT_CYCLES} = INT8 target {INT8_TARGET_CYCLES} x MAC ratio "
              f"{MAC_RATIO}, ideal 65536)")
        self.logger.info(f"BF16 matmul 256x256x256: {cycles} cycles; "
                         f"{cmd.describe() if cmd else ''}")
        self.sb.expect(cycles is not None, "the MATMUL's issue and completion were not seen")
        self.sb.expect(cycles is not None and cycles <= LIMIT_CYCLES,
                       f"BF16 matmul took {cycles} cycles, limit {LIMIT_CYCLES}")
        for rec_addr, job in ((r1, 1), (r2, 2), (r3, 3)):
            self.check_record(rec_addr, job, D.ST_OK)
        self.check_memory("memory after the BF16 matmul target")
        self.check_fp_case(3, case, onnx=False)
