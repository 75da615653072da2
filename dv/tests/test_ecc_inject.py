"""Scratchpad single-bit errors injected through the registers.

Each round arms INJ_CTRL (word or bank mode, one bit, data or check bits)
and runs a job that reads a block into the scratchpad with one DMA channel
(the armed write flips the chosen bit) and writes it back to memory with
another. The write-back reads the corrupted word: the data must come out
corrected (memory image against the model), the job completes with an OK
record (SPAD_SBE has log severity by default), and the register file
reports exactly one corrected error: ECC_SBE_COUNT and FLT_COUNT8 up by
one, FLT_STATUS bit 8, IRQ_STATUS.fault and irq_fault, and the first-error
capture (SPAD_SBE, the job's id, info = DMA client in bits 39:37 and the word
address) against the model's fault record. In bank mode the first word of
the bank written is the corrupted one; that round answers the read bursts
in order so that the words arrive in address order. INJ_CTRL.arm must read 0 once
the injection happened. A last round arms a bit index above 71, which flips
nothing: the arm clears and no error is counted.
"""

import pyuvm

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_ECC_INJECT = 0xECC1
INFO_CLIENT_LSB = 37


def bank_of(word, banks):
    """Bank of a word address (scratchpad, "Address mapping")."""
    bits = banks.bit_length() - 1
    return (word & (banks - 1)) ^ ((word >> bits) & (banks - 1))


@pyuvm.test()
class TestEccInject(NhBaseTest):
    """Injected single-bit errors: corrected, counted, reported."""

    SEED = SEED_ECC_INJECT
    CYCLE_LIMIT = 200_000
    RING_SIZES = (16, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(4, 30), wr_lat=(4, 30), r_stall=0.1)

    async def inj_ctrl(self, bit0, bank_mode=False):
        """Arm a one-bit injection with the fields in the same write."""
        value = 0x1 | (int(bank_mode) << 1) | (bit0 << 8)
        await self.regs.wr(D.REG_INJ_CTRL, value)
        armed = await self.regs.rd(D.REG_INJ_CTRL)
        self.sb.expect(armed == value, f"INJ_CTRL {armed:#x} after arming, wrote {value:#x}")

    async def counters(self):
        return (await self.regs.rd(D.REG_ECC_SBE_COUNT),
                await self.regs.rd(D.REG_ECC_DBE_COUNT),
                await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_SPAD_SBE))

    async def run_round(self, job, nbytes, bit, bank_mode, target):
        """One job: read into the scratchpad, write back. ``target`` is the
        word address (word mode) or the bank index (bank mode). Returns the
        corrupted word address the specification predicts, or None."""
        spad = int(self.rng.integers(0, self.cfg.spad_bytes // 2 // 8)) * 8
        words = list(range(spad // 8, (spad + nbytes) // 8))
        if not bank_mode:
            target = words[int(self.rng.integers(0, len(words)))]
            hit = target
        else:
            # The first write in time: read bursts answered in order, so
            # the words arrive in address order.
            self.mem_cfg.reorder = False
            self.mem_cfg.interleave = False
            hit = next((w for w in words if bank_of(w, self.cfg.spad_banks) == target), None)
        await self.regs.wr(D.REG_INJ_ADDR, target)
        await self.inj_ctrl(bit, bank_mode)
        src = self.builder.put(self.fill_random(nbytes))
        dst = self.builder.alloc(nbytes)
        descs, rec = self.builder.job(job, [
            D.dma(job, 0, "rd", src, spad, nbytes, max_len=3),
            D.dma(job, 1, "wr", dst, spad, nbytes, fence=True),
        ])  # yapf: disable
        await self.submit(0, descs)
        cons, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.sb.expect(state != D.RING_ST_HALTED, f"job {job:#x} halted ring 0")
        self.check_record(rec, job, D.ST_OK)
        self.check_memory(f"memory after job {job:#x} (corrected data)")
        self.mem_cfg.reorder = True
        self.mem_cfg.interleave = True
        ctrl = await self.regs.rd(D.REG_INJ_CTRL)
        self.sb.expect(ctrl & 1 == 0, f"INJ_CTRL.arm still set ({ctrl:#x}) after the write")
        return hit if bit < 72 else None

    async def body(self):
        nbytes = 32 * 8
        rounds = [
            ("word mode, data bit", int(self.rng.integers(0, 64)), False, None),
            ("word mode, check bit", int(self.rng.integers(64, 72)), False, None),
            ("bank mode", int(self.rng.integers(0, 72)), True,
             int(self.rng.integers(0, self.cfg.spad_banks))),
            ("bit index above 71", int(self.rng.integers(72, 128)), False, None),
        ]
        job = 0x80
        for name, bit, bank_mode, target in rounds:
            before = await self.counters()
            hit = await self.run_round(job, nbytes, bit, bank_mode, target)
            after = await self.counters()
            exp_new = 0 if hit is None else 1
            self.logger.info(f"{name}: bit {bit}, corrupted word {hit}, SBE/DBE/FLT_COUNT8 "
                             f"{before} -> {after}")
            self.sb.expect(after[0] - before[0] == exp_new,
                           f"{name}: ECC_SBE_COUNT {before[0]} -> {after[0]}")
            self.sb.expect(after[1] == before[1], f"{name}: ECC_DBE_COUNT changed")
            self.sb.expect(after[2] - before[2] == exp_new,
                           f"{name}: FLT_COUNT8 {before[2]} -> {after[2]}")
            if hit is not None:
                # The corrected word is read by the job's write: the
                # scratchpad's event names the running job.
                info = (D.SC_DMA << INFO_CLIENT_LSB) | hit
                self.model.faults.spad_event(D.FLT_SPAD_SBE, info, job)
                self.model.irq_status |= self.model.IRQ_FAULT
            await self.check_fault_record(f"{name}: fault record")
            irq = await self.regs.rd(D.REG_IRQ_STATUS)
            self.sb.expect(irq == self.model.irq_status,
                           f"{name}: IRQ_STATUS {irq:#x}, model {self.model.irq_status:#x}")
            self.sb.expect(int(self.dut.irq_fault.value) == (irq >> 1 & 1),
                           f"{name}: irq_fault differs from IRQ_STATUS.fault")
            await self.clear_faults()
            job += 1
