"""Every register of the register map: reset value, access type, strobes,
unmapped offsets.

Straight out of reset (before any write) every mapped register reads its
reset value from the register map's summary table, the configuration
registers the table of the shipped configuration, STATUS only init_done, and
PERF_CYCLES the core cycles since reset. Then, at three random ratios of the
register clock to the core clock, with random AXI4-Lite back-pressure:

* RW fields: random values read back through the writable mask (reserved
  bits read 0; KL_SHIFT reads back bits 4:0 clamped to 6..16), and
  single-byte writes change only the strobed byte;
* RO registers: a write answers OKAY and changes nothing;
* W1 and W1S bits: FLT_CLEAR, RING_CTRL.restart and PERF_CTRL read 0;
  INJ_CTRL.arm, CMDQ_INJ.arm and CSUM_INJ.arm read 1 once armed (with targets that never
  fire) and a later write of 0 leaves them armed; LS_INJ.arm with each group
  5..7 (which inverts nothing) is taken at once: it reads 0 at the next read,
  the group field keeps the written group, bit 31 (the lockstep pair is
  built) stays 1, and no LOCKSTEP event reaches the fault manager (FLT_STATUS
  bit 17 clear, FLT_COUNT17 unchanged);
* LS_INJ: reset 0x80000000 (bit 31 reads 1 in both shipped configurations),
  bits 10:8 RW, bit 31 RO (a write of 0 leaves it 1); the random RW writes
  keep bit 0 low (an arm of groups 0..4 is the self-test test's subject);
* every unmapped word offset answers SLVERR with read data 0 on reads and
  on writes, and the writes change no register.

(The AXI4-Lite master of the test bench aligns every address to the word,
so the rule that address bits 1:0 are ignored is not exercised.)

The W1C registers are exercised with a DESC event of a descriptor outside a
job (recorded and counted only, no job to abort): FLT_STATUS, IRQ_STATUS,
IRQ_RAW, the first-error capture and FLT_CLEAR against the model, W1C with
a zero write, with the strobe of another byte and with the bit itself.
CTRL.abort is not written (its abort sequence is the subject of the abort
tests).
"""

import logging

import numpy as np
import pyuvm
from cocotbext.axi.constants import AxiResp

from env.nh_base_test import NhBaseTest, ring_reg
from model import nh_desc as D

SEED_REG_MAP = 0x4E61

# Register map summary, typed from the specification: offset -> (name, reset,
# RW mask). Reset None: a live or configuration value checked separately.
RO = "RO"
# KL_SHIFT stores bits 4:0 of a write clamped to this range.
KL_SHIFT_MIN = 6
KL_SHIFT_MAX = 16


# LS_INJ bit 31: RO, 1 when the lockstep pair is built (both shipped
# configurations).
LS_INJ_PAIR = 0x80000000


def _stored(name, value, mask):
    """Value a RW register holds after a write of value (whole word)."""
    if name == "KL_SHIFT":
        return min(max(value & mask, KL_SHIFT_MIN), KL_SHIFT_MAX)
    if name == "LS_INJ":
        return (value & mask) | LS_INJ_PAIR
    return value & mask


def _map(cfg):
    regs = {
        0x000: ("ID", 0x4E484E50, RO),
        0x004: ("VERSION", 0x00000100, RO),
        0x008: ("CFG0", None, RO),
        0x00C: ("CFG1", None, RO),
        0x010: ("CFG2", None, RO),
        0x014: ("CFG3", None, RO),
        0x020: ("CTRL", 0, 0x1),
        0x024: ("STATUS", None, RO),
        0x080: ("IRQ_STATUS", 0, "W1C"),
        0x084: ("IRQ_MASK", 0, 0x3),
        0x088: ("IRQ_RAW", 0, RO),
        0x100: ("FLT_STATUS", 0, "W1C"),
        0x104: ("FLT_MASK", 0xFFFFFFFF, 0xFFFFFFFF),
        0x108: ("FLT_SEV0", 0x65545555, 0xFFFFFFFF),
        0x10C: ("FLT_SEV1", 0x00000009, 0xFFFFFFFF),
        0x110: ("FLT_FIRST_SRC", 0, RO),
        0x114: ("FLT_FIRST_JOB", 0, RO),
        0x118: ("FLT_FIRST_LO", 0, RO),
        0x11C: ("FLT_FIRST_HI", 0, RO),
        0x120: ("FLT_CLEAR", 0, "W1"),
        0x200: ("WDOG_LIMIT", 0, 0xFFFFFFFF),
        0x204: ("AXI_TIMEOUT", 0, 0xFFFFFFFF),
        0x208: ("QUIESCE_LIMIT", 0, 0xFFFFFFFF),
        0x240: ("SCRUB_CTRL", 0, 0xFFFFFF01),
        0x244: ("INJ_CTRL", 0, 0x007F7F06),
        0x248: ("INJ_ADDR", 0, 0xFFFFFFFF),
        0x24C: ("ECC_SBE_COUNT", 0, RO),
        0x250: ("ECC_DBE_COUNT", 0, RO),
        0x254: ("SPAD_PRIO", 0x000001BE, 0x00000FFF),
        0x258: ("KL_BASE", 0, 0xFFFFFFC0),
        0x25C: ("KL_SHIFT", KL_SHIFT_MIN, 0x0000001F),
        0x280: ("CMDQ_INJ", 0, 0x000F1F00),
        0x284: ("CSUM_INJ", 0, 0x001F1F02),
        0x288: ("CSUM_INJ_MASK", 0, 0xFFFFFFFF),
        # RW mask: the group field; bit 0 (W1S arm) and bit 31 (RO) apart.
        0x290: ("LS_INJ", LS_INJ_PAIR, 0x00000700),
        0x340: ("PERF_AXI_RD", 0, RO),
        0x344: ("PERF_AXI_WR", 0, RO),
        0x348: ("PERF_AR_STALL", 0, RO),
        0x34C: ("PERF_CYCLES", None, RO),
        0x350: ("PERF_CTRL", 0, "W1"),
    }
    for r in range(2):
        base = 0x040 + 0x20 * r
        regs[base + 0x00] = (f"RING{r}_BASE_LO", 0, 0xFFFFFFC0)
        regs[base + 0x04] = (f"RING{r}_BASE_HI", 0, 0x000000FF)
        regs[base + 0x08] = (f"RING{r}_SIZE", 0, 0x0000FFFF)
        regs[base + 0x0C] = (f"RING{r}_PROD", 0, 0x0000FFFF)
        regs[base + 0x10] = (f"RING{r}_CONS", 0, RO)
        regs[base + 0x14] = (f"RING{r}_STATE", 0, RO)
        regs[base + 0x18] = (f"RING{r}_CTRL", 0, 0x1)
    for n in range(32):
        regs[0x140 + 4 * n] = (f"FLT_COUNT{n}", 0, RO)
    for n in range(9):
        regs[0x300 + 4 * n] = (f"PERF_BUSY{n}", 0, RO)
    return regs


# Unmapped ranges as the access rules list them (inclusive word offsets).
UNMAPPED_RANGES = [(0x018, 0x01C), (0x028, 0x03C), (0x05C, 0x05C), (0x07C, 0x07C),
                   (0x08C, 0x0FC), (0x124, 0x13C), (0x1C0, 0x1FC), (0x20C, 0x23C),
                   (0x260, 0x27C), (0x28C, 0x28C), (0x294, 0x2FC), (0x324, 0x33C),
                   (0x354, 0xFFC)]

# RW registers whose random values could start activity: written, checked
# and restored with CTRL.enable and the ring enables low.
RW_RESTORE_ZERO = ("WDOG_LIMIT", "AXI_TIMEOUT", "QUIESCE_LIMIT", "SCRUB_CTRL")


@pyuvm.test()
class TestRegMap(NhBaseTest):
    """Reset values, access types, strobes and SLVERR of the whole map."""

    SEED = SEED_REG_MAP
    CYCLE_LIMIT = 1_200_000
    REG_STALL = 0.2
    FINAL_FAULT_CHECK = True

    def build_phase(self):
        rng = np.random.default_rng(SEED_REG_MAP + 1)
        self.CLOCK_RATIO = float(rng.uniform(1.2, 6.0))
        super().build_phase()

    # ------------------------------------------------------------ helpers
    def expect_eq(self, got, exp, what):
        return self.sb.expect(got == exp, f"{what}: read {got:#010x}, expected {exp:#010x}")

    async def expect_slverr(self, off, what):
        value, resp = await self.regs.read(off)
        self.sb.expect(resp == AxiResp.SLVERR and value == 0,
                       f"{what} read of 0x{off:03x}: response {resp}, data {value:#x}")

    async def check_shadow(self, what):
        """Every RW register against the values the test wrote last."""
        for off, exp in sorted(self.shadow.items()):
            got = await self.regs.rd(off)
            self.expect_eq(got, exp, f"{what}: {self.map[off][0]} (0x{off:03x})")

    # ------------------------------------------------------------ body
    async def body(self):
        # The bus driver's per-access log lines would dominate the run time.
        self.regs.master.write_if.log.setLevel(logging.WARNING)
        self.regs.master.read_if.log.setLevel(logging.WARNING)
        self.map = _map(self.cfg)
        mapped = set(self.map)
        listed = set()
        for lo, hi in UNMAPPED_RANGES:
            listed |= set(range(lo, hi + 4, 4))
        # The two tables of the specification describe one partition.
        assert mapped.isdisjoint(listed) and mapped | listed == set(range(0, 0x1000, 4))
        self.logger.info(f"register clock ratio {self.CLOCK_RATIO:.3f}")
        await self.reset_values()
        self.shadow = {off: r[1] for off, r in self.map.items()
                       if r[2] not in (RO, "W1", "W1C")}
        for rnd in range(3):
            if rnd:
                ratio = float(self.rng.uniform(0.5, 7.0))
                await self.env.clocks.set_reg_ratio(ratio, int(self.rng.integers(0, 5000)))
                self.logger.info(f"register clock ratio now {ratio:.3f}")
            await self.rw_fields(rnd)
            await self.ro_registers()
            await self.unmapped(rnd)
            await self.check_shadow(f"round {rnd}: after the unmapped writes")
        await self.restore()
        await self.w1c_and_capture()
        await self.w1_and_w1s()
        self.logger.info(f"{self.regs.accesses} register accesses")

    async def bring_up(self, enable=True):
        """Reset only: the reset values are read before any write."""
        await self.env.clocks.reset()
        self.reset_done = self.cycle

    async def reset_values(self):
        await self.wait_init()
        cfg_regs = self.cfg.cfg_registers()
        for off in sorted(self.map):
            name, reset, _ = self.map[off]
            before = self.cycle
            got = await self.regs.rd(off)
            if name.startswith("CFG"):
                self.expect_eq(got, cfg_regs[int(name[3])], f"reset value of {name}")
            elif name == "STATUS":
                # init_done only: no job has run (job id as the model has it).
                self.expect_eq(got, self.model.reg_read(D.REG_STATUS),
                               "STATUS after the zero sweep")
            elif name == "PERF_CYCLES":
                # Counting from the end of reset: at least the cycles up to the
                # read's start, at most those up to its answer plus the
                # reset-synchronizer and register-clock release.
                slack = int(8 * self.CLOCK_RATIO) + 16
                lo = before - self.reset_done
                hi = self.cycle - self.reset_done + slack
                self.sb.expect(lo <= got <= hi,
                               f"PERF_CYCLES {got} after reset, expected {lo}..{hi}")
            else:
                self.expect_eq(got, reset, f"reset value of {name} (0x{off:03x})")

    async def rw_fields(self, rnd):
        regs = self.regs
        # Enables stay low so that the random ring and timer values start
        # nothing; CTRL itself is written with the abort bit clear.
        for off in sorted(self.shadow):
            name, _, mask = self.map[off]
            value = int(self.rng.integers(0, 1 << 32))
            if name == "CTRL" or name.endswith("_CTRL") and name.startswith("RING"):
                value &= ~0x3
            if name in ("INJ_CTRL", "CMDQ_INJ", "CSUM_INJ", "LS_INJ"):
                value &= ~0x1
            await regs.wr(off, value)
            self.shadow[off] = _stored(name, value, mask)
            self.expect_eq(await regs.rd(off), self.shadow[off],
                           f"round {rnd}: RW {name} after writing {value:#010x}")
            # One byte lane: only that byte may change.
            lane = int(self.rng.integers(0, 4))
            byte = int(self.rng.integers(0, 256))
            if name == "CTRL" or name.startswith("RING") and name.endswith("_CTRL"):
                byte &= ~0x3 if lane == 0 else 0xFF
            if name in ("INJ_CTRL", "CMDQ_INJ", "CSUM_INJ", "LS_INJ") and lane == 0:
                byte &= ~0x1
            resp = await regs.write(off + lane, byte, nbytes=1)
            self.sb.expect(resp == AxiResp.OKAY, f"byte write of {name} answered {resp}")
            exp = (self.shadow[off] & ~(0xFF << 8 * lane)) | ((byte << 8 * lane) & mask)
            exp = _stored(name, exp, mask) if lane == 0 or name == "LS_INJ" else exp & mask
            self.shadow[off] = exp
            self.expect_eq(await regs.rd(off), exp,
                           f"round {rnd}: {name} after writing byte {byte:#04x} in lane {lane}")

    async def ro_registers(self):
        for off in sorted(self.map):
            name, _, access = self.map[off]
            if access != RO:
                continue
            before = await self.regs.rd(off)
            resp = await self.regs.write(off, ~before & 0xFFFFFFFF)
            self.sb.expect(resp == AxiResp.OKAY, f"write of RO {name} answered {resp}")
            after = await self.regs.rd(off)
            if name == "PERF_CYCLES":
                self.sb.expect(after > before, f"PERF_CYCLES went from {before} to {after} "
                               "across a write")
            else:
                self.expect_eq(after, before, f"RO {name} after a write of its complement")

    async def unmapped(self, rnd):
        offsets = [off for off in range(0, 0x1000, 4) if off not in self.map]
        # Every unmapped word on the first round, a random quarter later.
        if rnd:
            offsets = sorted(self.rng.choice(offsets, size=len(offsets) // 4, replace=False))
        for off in offsets:
            await self.expect_slverr(int(off), "unmapped")
            # A whole word, or one byte lane (never spilling into the next word).
            lane = int(self.rng.integers(0, 5))
            if lane == 4:
                resp = await self.regs.write(int(off), int(self.rng.integers(0, 1 << 32)))
            else:
                resp = await self.regs.write(int(off) + lane, int(self.rng.integers(0, 256)),
                                             nbytes=1)
            self.sb.expect(resp == AxiResp.SLVERR,
                           f"write of unmapped 0x{int(off):03x} answered {resp}")
        self.logger.info(f"round {rnd}: {len(offsets)} unmapped offsets read and written")

    async def restore(self):
        """Reset values back in every RW register (the model's view too)."""
        for off in sorted(self.shadow):
            reset = self.map[off][1]
            await self.reg_wr(off, reset)
            self.shadow[off] = reset
        await self.check_shadow("after restoring the reset values")

    async def w1c_and_capture(self):
        regs = self.regs
        await self.reg_wr(D.REG_IRQ_MASK, 0x3)
        self.shadow[D.REG_IRQ_MASK] = 0x3
        await self.program_rings((0,))
        await self.reg_wr(D.REG_CTRL, 0x1)
        self.shadow[D.REG_CTRL] = 0x1
        # A NOP outside a job: a DESC event while no job runs.
        job = 0x3C
        prod = await self.submit(0, [D.nop(job)])
        for _ in range(100):
            cons, _ = await self.ring_state(0)
            if cons == prod:
                break
            await self.cycles(64)
        await self.cycles(64)
        self.model.run()
        self.builder.rings[0].retire(cons)
        await self.check_ring_regs((0,))
        got = await self.check_fault_record("DESC event outside a job")
        irq = await regs.rd(D.REG_IRQ_STATUS)
        self.expect_eq(irq, self.model.reg_read(D.REG_IRQ_STATUS), "IRQ_STATUS after the event")
        self.expect_eq(await regs.rd(D.REG_IRQ_RAW), irq, "IRQ_RAW after the event")
        count = await regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC)
        self.expect_eq(count, self.model.reg_read(D.REG_FLT_COUNT0 + 4 * D.FLT_DESC),
                       "FLT_COUNT1 (DESC)")
        self.sb.expect(int(self.dut.irq_fault.value) == 1, "irq_fault low after the event")
        bit = 1 << D.FLT_DESC
        # W1C: zero, another byte lane, another bit: no effect.
        for value, nbytes, lane, what in ((0, 4, 0, "a zero write"),
                                          (0xFF, 1, 1, "a write of byte lane 1"),
                                          (~bit & 0xFFFFFFFF, 4, 0, "a write of other bits")):
            await regs.write(D.REG_FLT_STATUS + lane, value, nbytes=nbytes)
            self.expect_eq(await regs.rd(D.REG_FLT_STATUS), got["status"],
                           f"FLT_STATUS after {what}")
            await regs.write(D.REG_IRQ_STATUS + lane, value, nbytes=nbytes)
            self.expect_eq(await regs.rd(D.REG_IRQ_STATUS), irq, f"IRQ_STATUS after {what}")
        # The capture stays through everything but FLT_CLEAR.
        await regs.write(D.REG_FLT_CLEAR, 0x0)
        await self.check_fault_record("capture after a zero write of FLT_CLEAR")
        await self.reg_wr(D.REG_FLT_STATUS, bit)
        self.expect_eq(await regs.rd(D.REG_FLT_STATUS), 0, "FLT_STATUS after W1C")
        await self.check_fault_record("capture after W1C of FLT_STATUS")
        await self.reg_wr(D.REG_IRQ_STATUS, 0x2)
        self.expect_eq(await regs.rd(D.REG_IRQ_STATUS), 0, "IRQ_STATUS after W1C")
        self.expect_eq(await regs.rd(D.REG_IRQ_RAW), 0, "IRQ_RAW after W1C")
        await self.cycles(8)
        self.sb.expect(int(self.dut.irq_fault.value) == 0, "irq_fault high after W1C")
        before = {off: await regs.rd(off) for off in (D.REG_FLT_FIRST_JOB, D.REG_FLT_FIRST_LO,
                                                       D.REG_FLT_FIRST_HI)}
        await self.reg_wr(D.REG_FLT_CLEAR, 0x1)
        src = await regs.rd(D.REG_FLT_FIRST_SRC)
        self.sb.expect(src >> 31 == 0 and (src & 0x1F) == (got["src"] & 0x1F),
                       f"FLT_FIRST_SRC {src:#x} after FLT_CLEAR: valid must fall, the "
                       "source stay")
        for off, value in before.items():
            self.expect_eq(await regs.rd(off), value,
                           f"{self.map[off][0]} after FLT_CLEAR (kept until the next capture)")
        self.expect_eq(await regs.rd(D.REG_FLT_CLEAR), 0, "FLT_CLEAR reads 0")

    async def w1_and_w1s(self):
        regs = self.regs
        # RING_CTRL.restart on an idle ring: reads 0, the enable stays.
        await self.reg_wr(ring_reg(0, D.RING_CTRL), 0x3)
        self.expect_eq(await regs.rd(ring_reg(0, D.RING_CTRL)), 0x1, "RING0_CTRL after restart")
        # PERF_CTRL: reads 0 and clears the counters.
        await regs.wr(D.REG_PERF_CTRL, 0x1)
        after = self.cycle
        self.expect_eq(await regs.rd(D.REG_PERF_CTRL), 0, "PERF_CTRL reads 0")
        cycles = await regs.rd(D.REG_PERF_CYCLES)
        self.sb.expect(cycles <= self.cycle - after + 64,
                       f"PERF_CYCLES {cycles} after PERF_CTRL.clear, {self.cycle - after} "
                       "cycles later")
        # INJ_CTRL.arm with a bank index that selects nothing: stays armed;
        # a later field write with bit 0 low keeps it armed.
        await regs.wr(D.REG_INJ_ADDR, 0xFFFFFFFF)
        await regs.wr(D.REG_INJ_CTRL, 0x00050003)
        self.expect_eq(await regs.rd(D.REG_INJ_CTRL), 0x00050003, "INJ_CTRL after arming")
        await regs.wr(D.REG_INJ_CTRL, 0x00000202)
        self.expect_eq(await regs.rd(D.REG_INJ_CTRL), 0x00000203,
                       "INJ_CTRL after a field write with bit 0 low (still armed)")
        # CMDQ_INJ.arm: armed until a descriptor issues (none follows).
        await regs.wr(D.REG_CMDQ_INJ, 0x00030501)
        self.expect_eq(await regs.rd(D.REG_CMDQ_INJ), 0x00030501, "CMDQ_INJ after arming")
        await regs.wr(D.REG_CMDQ_INJ, 0x00000000)
        self.expect_eq(await regs.rd(D.REG_CMDQ_INJ), 0x00000001,
                       "CMDQ_INJ after a zero write (still armed)")
        # CSUM_INJ.arm: armed until an INT8 tile starts (none follows).
        await regs.wr(D.REG_CSUM_INJ, 0x00020103)
        self.expect_eq(await regs.rd(D.REG_CSUM_INJ), 0x00020103, "CSUM_INJ after arming")
        await regs.wr(D.REG_CSUM_INJ, 0x00000000)
        self.expect_eq(await regs.rd(D.REG_CSUM_INJ), 0x00000001,
                       "CSUM_INJ after a zero write (still armed)")
        await self.ls_inj_no_event_groups()

    async def ls_inj_no_event_groups(self):
        """LS_INJ.arm with the groups 5..7: the comparator takes the arm in
        the next compare and ``ls_inj_done`` clears bit 0, far sooner than
        one register access, and no event is raised."""
        regs = self.regs
        status = await regs.rd(D.REG_FLT_STATUS)
        count_off = D.REG_FLT_COUNT0 + 4 * D.FLT_LOCKSTEP
        count = await regs.rd(count_off)
        for group in (5, 6, 7):
            await self.reg_wr(D.REG_LS_INJ, (group << 8) | 1)
            exp = LS_INJ_PAIR | (group << 8)
            self.expect_eq(await regs.rd(D.REG_LS_INJ), exp,
                           f"LS_INJ after arming group {group} (arm taken, bit 0 clear)")
            # A whole-word write of 0 clears the group, not bit 31.
            await self.reg_wr(D.REG_LS_INJ, 0)
            self.expect_eq(await regs.rd(D.REG_LS_INJ), LS_INJ_PAIR,
                           f"LS_INJ after a zero write following group {group}")
        await self.cycles(32)
        got = await regs.rd(D.REG_FLT_STATUS)
        self.sb.expect(not got >> D.FLT_LOCKSTEP & 1 and got == status,
                       f"FLT_STATUS {got:#x} after LS_INJ arms of groups 5..7 (was {status:#x})")
        self.expect_eq(await regs.rd(count_off), count,
                       "FLT_COUNT17 after LS_INJ arms of groups 5..7")
