"""Injection controls (scratchpad unit page, Error injection): word mode
selects one word, bank mode every word of one bank (writes to other banks
are not injected; the first write to the bank is); an address at or above
SPAD_WORDS (word mode) or SPAD_BANKS (bank mode) selects nothing and never
pulses inj_done; an inj_arm while armed replaces the pending request; a bit
index above 71 flips nothing; inj_double with equal bits flips one bit; a
partial write to a poisoned word is not a write and leaves the injection
armed; injection also applies to a partial-write write-back."""

import pyuvm
from cocotb.triggers import ClockCycles

from spad_base_test import SpadBaseTest

CONFIGS = ("smallcell", "macrocell")
SEED_INJ_MODES = 0x1A1


@pyuvm.test()
class TestSpadInjModes(SpadBaseTest):
    """Word and bank mode, replacement, out-of-range selectors."""

    SEED = SEED_INJ_MODES
    CYCLE_LIMIT = 60_000

    async def access(self, ops, extra=14):
        """ops: (write?, addr, mask) issued on rotating lanes, 6 cycles apart."""
        lanes = self.p.all_lanes()
        for i, (write, addr, mask) in enumerate(ops):
            client, lane = lanes[i % len(lanes)]
            await ClockCycles(self.dut.clk, 6)
            if write:
                self.write(client, lane, addr, self.rand_word(), mask)
            else:
                self.read(client, lane, addr)
            await self.wait_idle()
        await ClockCycles(self.dut.clk, extra)

    async def body(self):
        p = self.p
        ctrl = self.env.ctrl
        row = 10
        # Bank mode: writes to two other banks, then to the selected bank.
        target = 1
        others = [p.addr_of((target + 1) % p.banks, row), p.addr_of((target + 2) % p.banks, row)]
        hit = p.addr_of(target, row + 1)
        after = p.addr_of(target, row + 2)
        await ctrl.arm(target, 5, 66, double=True, bank_mode=True)
        await self.access([(True, a, 0xFF) for a in others] + [(True, hit, 0xFF)]
                          + [(True, after, 0xFF)]
                          + [(False, a, 0) for a in others + [hit, after]])
        # Word mode out of range, then bank mode out of range: nothing.
        await ctrl.arm(p.words, 3)
        await self.access([(True, p.addr_of(0, row + 3), 0xFF)])
        await ctrl.arm(p.banks, 3, bank_mode=True)
        await self.access([(True, p.addr_of(b, row + 4), 0xFF) for b in range(p.banks)])
        # Replacement: arm word A, then word B; write A, then B.
        a = p.addr_of(2 % p.banks, row + 5)
        b = p.addr_of(3 % p.banks, row + 5)
        await ctrl.arm(a, 7)
        await ClockCycles(self.dut.clk, 2)
        await ctrl.arm(b, 70, 9, double=True)
        await self.access([(True, a, 0xFF), (True, b, 0xFF), (False, a, 0), (False, b, 0)])
        # Bit above 71 flips nothing (inj_done still pulses); equal bits with
        # inj_double flip one bit.
        c = p.addr_of(0, row + 6)
        await ctrl.arm(c, 72)
        await self.access([(True, c, 0xFF), (False, c, 0)])
        d = p.addr_of(1 % p.banks, row + 6)
        await ctrl.arm(d, 40, 40, double=True)
        await self.access([(True, d, 0xFF), (False, d, 0)])
        # A partial write to a poisoned word is no write: the armed injection
        # stays for the next write of the selected word.
        e = p.addr_of(2 % p.banks, row + 7)
        await ctrl.arm(e, 1, 2, double=True)
        await self.access([(True, e, 0xFF)])
        await ctrl.arm(e, 30)
        await self.access([(True, e, 0x0F), (False, e, 0)])
        await self.access([(True, e, 0xFF), (True, e, 0xF0), (False, e, 0)])
        # Injection at a partial-write write-back.
        f = p.addr_of(3 % p.banks, row + 7)
        await ctrl.arm(f, 50)
        await self.access([(True, f, 0x3C), (False, f, 0)])
        assert self.sb.ref.inj_hits == 7, f"{self.sb.ref.inj_hits} injections in the reference"
