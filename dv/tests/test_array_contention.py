"""Array and drain with bubbles: GEMM and convolution under DMA scratchpad
traffic.

Each job loads its operands, runs a fenced MATMUL or CONV and, behind it in
the ring but not ordered against it, DMA commands on channels 0 to 2 that
keep the DMA lane of the scratchpad busy in every bank while the array runs:
scratchpad-to-scratchpad copies, memory reads into the scratchpad and
scratchpad reads to memory, in a region of their own (sources filled by an
earlier job). The fenced result DMA follows. Three settings of SPAD_PRIO
(registers, "Scratchpad ECC, scrubber, injection and arbitration"): the reset
priorities (operands above the DMA), the DMA above the operand and vector
clients, and every client at one level (round robin). A read-only monitor on
the array edge counts the k-step cycles without valid operands, the operand
grants lost and the DMA grants between each command's first and last
k-step: the DMA must have been granted in that window, and with the DMA at
or above the operands some operand grants must have been lost (otherwise the
test did not create the bubbles it is about). Results, byte for byte, against
the model (every copy included) and against onnxruntime.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_array_test import NhArrayTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CONTENTION = 0xC047
# SPAD_PRIO: 2 bits per client, NH_SC_* order (DMA, OPA, OPB, VEC, SEL).
PRIO_RESET = 0x1BE
PRIO_DMA_FIRST = 0x1AB
PRIO_EQUAL = 0x1FF
PHASES = [("reset priorities", PRIO_RESET, False), ("DMA first", PRIO_DMA_FIRST, True),
          ("round robin", PRIO_EQUAL, True)]
BLOCK = 512
ROUNDS = 4


@pyuvm.test()
class TestArrayContention(NhArrayTest):
    """Exact results with the DMA hammering the operand banks."""

    SEED = SEED_CONTENTION
    CYCLE_LIMIT = 600_000
    RING_SIZES = (64, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(1, 6), wr_lat=(1, 6))

    def hammer_base(self):
        return self.cfg.spad_bytes // 2

    def region(self, chan, which):
        """Scratchpad region of a channel: 0 source, 1 copy, 2 landing."""
        return self.hammer_base() + (3 * chan + which) * BLOCK

    async def fill_sources(self, job):
        body = []
        for chan in range(3):
            src = self.builder.put(self.fill_random(BLOCK))
            body.append(D.dma(job, chan, "rd", src, self.region(chan, 0), BLOCK))
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        await self.wait_ring(0)
        self.check_record(rec, job)

    def hammers(self, job):
        """Every command of a channel writes the same bytes to the same place
        in each round, so the result does not depend on how far the
        channel's commands overlap."""
        body = []
        lands = [self.builder.put(self.fill_random(BLOCK)) for _ in range(3)]
        for _ in range(ROUNDS):
            for chan in range(3):
                src = self.region(chan, 0)
                land = lands[chan]
                out = self.builder.alloc(BLOCK)
                body.append(D.dma(job, chan, "s2s", src, self.region(chan, 1), BLOCK))
                body.append(D.dma(job, chan, "rd", land, self.region(chan, 2), BLOCK))
                body.append(D.dma(job, chan, "wr", out, src, BLOCK))
        return body

    def case(self, kind):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        if kind == "matmul":
            fields = dict(m=4 * rows + 1, n=2 * cols + 1, k=100)
        else:
            fields = dict(batch=1, kh=3, kw=3, sh=1, sw=1, dh=1, dw=1, halo_dma=True, c=16,
                          pad=(1, 1, 1, 1), h=rows + 2, w=rows + 1, n=cols + 2)
        p = NhArrayCase.params(kind, self.rng, self.cfg, **fields)
        return NhArrayCase(kind, self.rng, p)

    async def body(self):
        job = 1
        await self.fill_sources(job)
        job += 1
        for name, prio, contended in PHASES:
            await self.regs.wr(D.REG_SPAD_PRIO, prio)
            for kind in ("matmul", "conv"):
                await self.run_contended(job, name, kind, contended)
                job += 1
        await self.regs.wr(D.REG_SPAD_PRIO, PRIO_RESET)

    async def run_contended(self, job, name, kind, contended):
        case = self.case(kind)
        end = case.place(self.builder, 0, self.cfg.spad_bytes)
        if end > self.hammer_base():
            raise ValueError("the case overlaps the DMA's scratchpad region")
        descs = case.descriptors(job)
        nload = len(case.loads)
        body = descs[:nload + 1] + self.hammers(job) + descs[nload + 1:]
        mon = self.start_monitor()
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        self.logger.info(f"job {job} ({name}): {case.describe()}")
        _, state = await self.wait_ring(0)
        await self.wait_quiet()
        mon.stop()
        what = f"job {job} ({name}, {kind})"
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring halted")
        self.check_record(rec, job)
        self.check_memory(f"memory after {what}")
        self.check_case_onnx(job, case)
        self.sb.expect(len(mon.commands) == 1, f"{what}: {len(mon.commands)} ARRAY commands")
        if not mon.commands:
            return
        cmd = mon.commands[0]
        self.check_command_shape(cmd, case, what)
        lost = len(mon.lost_near(cmd.last_k or 0, (cmd.last_k or 0) - (cmd.first_k or 0)))
        print(f"ARRAY CONTENTION: {name} {kind}: {cmd.ksteps} k-steps, {cmd.bubbles} empty "
              f"k-step cycles, {lost} operand grants lost, {cmd.dma_grants} DMA grants "
              "between the first and last k-step")
        self.sb.expect(cmd.dma_grants > 0, f"{what}: no DMA grant while the array ran")
        if contended:
            self.sb.expect(lost > 0, f"{what}: the DMA took no operand grant")
