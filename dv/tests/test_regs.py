"""Register access through the AXI4-Lite port and the clock-domain bridge.

Identification and configuration readback against the configuration table
and the model, RW registers with their writable bits, RO registers that
ignore writes, W1C interrupt and fault status, and SLVERR on unmapped
offsets, all at a random register-clock ratio with random AXI4-Lite
back-pressure on every channel.
"""

import numpy as np
import pyuvm
from cocotbext.axi.constants import AxiResp

from env.nh_base_test import NhBaseTest, ring_reg
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_REGS = 0x5E61

# RW registers: (offset, writable mask) from the register map.
RW_REGS = [
    (D.REG_IRQ_MASK, 0x3),
    (D.REG_FLT_MASK, 0xFFFFFFFF),
    (D.REG_FLT_SEV0, 0xFFFFFFFF),
    (D.REG_FLT_SEV1, 0xFFFFFFFF),
    (D.REG_WDOG_LIMIT, 0xFFFFFFFF),
    (D.REG_AXI_TIMEOUT, 0xFFFFFFFF),
    (D.REG_QUIESCE_LIMIT, 0xFFFFFFFF),
    (ring_reg(0, D.RING_BASE_LO), 0xFFFFFFC0),
    (ring_reg(0, D.RING_BASE_HI), 0xFF),
    (ring_reg(0, D.RING_SIZE), 0xFFFF),
    (ring_reg(1, D.RING_BASE_LO), 0xFFFFFFC0),
    (ring_reg(1, D.RING_BASE_HI), 0xFF),
    (ring_reg(1, D.RING_SIZE), 0xFFFF),
]

# RO registers whose value a write must not change.
RO_REGS = [D.REG_ID, D.REG_VERSION, D.REG_CFG0, D.REG_CFG1, D.REG_CFG2, D.REG_CFG3,
           ring_reg(0, D.RING_CONS), ring_reg(1, D.RING_CONS),
           ring_reg(0, D.RING_STATE), ring_reg(1, D.RING_STATE)]

# Offsets that no register of the map occupies.
UNMAPPED = [0x018, 0x01C, 0x028, 0x03C, 0x0A0, 0x0FC, 0x124, 0x1FC, 0x20C, 0x260, 0x284,
            0x3FC, 0x400, 0x7F0, 0xA04, 0xFFC]


@pyuvm.test()
class TestRegs(NhBaseTest):
    """ID/VERSION/CFG, RW/RO/W1C behaviour and SLVERR with back-pressure."""

    SEED = SEED_REGS
    CYCLE_LIMIT = 200_000
    REG_STALL = 0.35
    FINAL_FAULT_CHECK = False

    def build_phase(self):
        # Random register-clock ratio from the test's seed: 1.1x to 6.5x the
        # core period, including ratios near 1 and non-integer ratios.
        rng = np.random.default_rng(SEED_REGS + 1)
        self.CLOCK_RATIO = float(rng.uniform(1.1, 6.5))
        super().build_phase()

    async def body(self):
        regs = self.regs
        self.logger.info(f"register clock ratio {self.CLOCK_RATIO:.3f}")
        # Identification and configuration against the configuration table
        # and the model's view of the register map.
        self.sb.expect(await regs.rd(D.REG_ID) == D.ID_VALUE, "ID value")
        self.sb.expect(await regs.rd(D.REG_VERSION) == D.VERSION_VALUE, "VERSION value")
        for i, exp in enumerate(self.cfg.cfg_registers()):
            got = await regs.rd(D.REG_CFG0 + 4 * i)
            self.sb.expect(got == exp, f"CFG{i} = {got:#010x}, expected {exp:#010x}")
            self.sb.expect(got == self.model.reg_read(D.REG_CFG0 + 4 * i),
                           f"CFG{i} differs from the model")
        # Reset values the model knows (bring-up wrote IRQ_MASK, the rings and
        # CTRL; these come straight from reset).
        for off in (D.REG_FLT_MASK, D.REG_FLT_SEV0, D.REG_FLT_SEV1, D.REG_FLT_STATUS,
                    D.REG_IRQ_STATUS):
            got = await regs.rd(off)
            exp = self.model.reg_read(off)
            self.sb.expect(got == exp, f"reset value of 0x{off:03x}: {got:#x}, expected {exp:#x}")

        # RW: random values, read back through the writable mask, at the
        # starting ratio and at two more random ratios of the register clock.
        for rnd in range(3):
            if rnd:
                ratio = float(self.rng.uniform(0.6, 7.0))
                await self.env.clocks.set_reg_ratio(ratio, int(self.rng.integers(0, 5000)))
                self.logger.info(f"register clock ratio now {ratio:.3f}")
            for off, mask in RW_REGS:
                value = int(self.rng.integers(0, 1 << 32))
                await regs.wr(off, value)
                got = await regs.rd(off)
                self.sb.expect(got == value & mask,
                               f"RW 0x{off:03x}: wrote {value:#x}, read {got:#x}, mask {mask:#x}")
        # Restore the values the rest of the test relies on.
        for off in (D.REG_FLT_SEV0, D.REG_FLT_SEV1, D.REG_FLT_MASK):
            await regs.wr(off, self.model.reg_read(off))
        for off in (D.REG_WDOG_LIMIT, D.REG_AXI_TIMEOUT, D.REG_QUIESCE_LIMIT):
            await regs.wr(off, 0)
        await self.program_rings()

        # RO: a write leaves the value unchanged.
        for off in RO_REGS:
            before = await regs.rd(off)
            await regs.write(off, ~before & 0xFFFFFFFF)
            after = await regs.rd(off)
            self.sb.expect(after == before,
                           f"RO 0x{off:03x} changed from {before:#x} to {after:#x}")

        # W1C: a software abort with no job running records SW_ABORT and sets
        # IRQ_STATUS.fault; writing 0 leaves them, writing 1 clears them.
        await self.reg_wr(D.REG_CTRL, 0x3)
        await self.cycles(64)
        flt = await regs.rd(D.REG_FLT_STATUS)
        irq = await regs.rd(D.REG_IRQ_STATUS)
        exp_flt = self.model.reg_read(D.REG_FLT_STATUS)
        self.sb.expect(flt == exp_flt, f"FLT_STATUS {flt:#x} after abort, model {exp_flt:#x}")
        self.sb.expect(irq & 0x2, f"IRQ_STATUS.fault not set after abort ({irq:#x})")
        self.sb.expect(int(self.dut.irq_fault.value) == 1, "irq_fault low with fault unmasked")
        await regs.wr(D.REG_IRQ_STATUS, 0x0)
        self.sb.expect(await regs.rd(D.REG_IRQ_STATUS) == irq, "IRQ_STATUS changed by a 0 write")
        await self.reg_wr(D.REG_IRQ_STATUS, 0x2)
        await self.reg_wr(D.REG_FLT_STATUS, flt)
        irq2 = await regs.rd(D.REG_IRQ_STATUS)
        flt2 = await regs.rd(D.REG_FLT_STATUS)
        self.sb.expect(irq2 & 0x2 == 0, f"IRQ_STATUS.fault not cleared by W1C ({irq2:#x})")
        self.sb.expect(flt2 == 0, f"FLT_STATUS not cleared by W1C ({flt2:#x})")
        await self.cycles(8)
        self.sb.expect(int(self.dut.irq_fault.value) == 0, "irq_fault high after W1C")
        # IRQ_RAW shows status before the mask.
        await self.reg_wr(D.REG_IRQ_MASK, 0x0)
        await self.reg_wr(D.REG_CTRL, 0x3)
        await self.cycles(64)
        raw = await regs.rd(D.REG_IRQ_RAW)
        self.sb.expect(raw & 0x2, f"IRQ_RAW.fault not set with the mask off ({raw:#x})")
        self.sb.expect(int(self.dut.irq_fault.value) == 0, "irq_fault high with the mask off")
        first = await regs.rd(D.REG_FLT_FIRST_SRC)
        self.sb.expect(first >> 31 and first & 0x1F == D.FLT_SW_ABORT,
                       f"first-error capture {first:#x}, expected SW_ABORT")
        await regs.wr(D.REG_FLT_CLEAR, 0x1)
        first = await regs.rd(D.REG_FLT_FIRST_SRC)
        self.sb.expect(first >> 31 == 0, f"FLT_CLEAR left the capture valid ({first:#x})")

        # SLVERR on unmapped offsets, reads and writes.
        for off in UNMAPPED:
            _, resp = await regs.read(off)
            self.sb.expect(resp == AxiResp.SLVERR, f"read of unmapped 0x{off:03x} answered {resp}")
            resp = await regs.write(off, 0xA5A5A5A5)
            self.sb.expect(resp == AxiResp.SLVERR, f"write of unmapped 0x{off:03x} answered {resp}")
        # The port still works after the errors.
        self.sb.expect(await regs.rd(D.REG_ID) == D.ID_VALUE, "ID after SLVERR")
        self.logger.info(f"{regs.accesses} register accesses")
