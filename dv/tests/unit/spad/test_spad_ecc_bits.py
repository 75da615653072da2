"""ECC on every code bit: for each of the 72 positions, a single-bit error and
a double-bit error (that position and the next one, modulo 72) are injected
through the injection controls (word mode) on a full write, then the word is
read by a lane of a rotating client. A single-bit error must return the
written data corrected with one SBE event and one ecc_sbe pulse naming the
reading client and the word address; a double-bit error returns poison with a
DBE event. inj_done must pulse the cycle after the RAM write (grant + 2 for a
full write). Then the read-modify-write cases: a partial write onto a word
with a single-bit error repairs it (SBE event of the writer, later reads
clean); a partial write onto a double-bit word writes nothing (DBE event of
the writer, the word stays poisoned) until a full write clears it."""

import pyuvm
from cocotb.triggers import ClockCycles

from spad_base_test import SpadBaseTest

CONFIGS = ("smallcell", "macrocell")
SEED_ECC_BITS = 0xECC


@pyuvm.test()
class TestSpadEccBits(SpadBaseTest):
    """Single and double errors on all 72 bits, RMW over bad words."""

    SEED = SEED_ECC_BITS
    CYCLE_LIMIT = 120_000

    async def inject_write(self, client, lane, addr, bit0, bit1=0, double=False, mask=0xFF):
        await self.env.ctrl.arm(addr, bit0, bit1, double)
        await ClockCycles(self.dut.clk, 3)
        start = len(self.sb.grant_log)
        self.write(client, lane, addr, self.rand_word(), mask)
        await self.wait_idle(extra=8)
        grant = [g for g in self.sb.grant_log[start:] if g[3].addr == addr][0][0]
        done = [c for c in self.env.ctrl.inj_done_cycles if c > grant]
        delay = 2 if mask == 0xFF else 5
        if not done or done[0] != grant + delay:
            self.sb.error(f"inj_done for the write of {addr:#x} granted in {grant}: "
                          f"{done[:1]}, expected {grant + delay}")

    async def body(self):
        lanes = self.p.all_lanes()
        n = 0
        for double in (False, True):
            for bit in range(72):
                addr = self.p.addr_of(n % self.p.banks, 8 + n // self.p.banks)
                wc, wl = lanes[n % len(lanes)]
                rc, rl = lanes[(n + 1) % len(lanes)]
                await self.inject_write(wc, wl, addr, bit, (bit + 1) % 72, double)
                self.read(rc, rl, addr)
                await self.wait_idle(extra=12)
                n += 1
        seen = self.sb.events_seen
        sbe = sum(1 for e in seen if e[1] == "sbe")
        dbe = sum(1 for e in seen if e[1] == "dbe")
        if (sbe, dbe) != (72, 72):
            self.sb.error(f"{sbe} SBE and {dbe} DBE events, expected 72 and 72")
        # Read-modify-write over a single-bit and a double-bit word.
        for i in range(8):
            a_sbe = self.p.addr_of(i % self.p.banks, 100 + i)
            a_dbe = self.p.addr_of((i + 1) % self.p.banks, 120 + i)
            wc, wl = lanes[i % len(lanes)]
            pc, pl = lanes[(i + 2) % len(lanes)]
            rc, rl = lanes[(i + 3) % len(lanes)]
            bit = int(self.rng.integers(0, 72))
            await self.inject_write(wc, wl, a_sbe, bit)
            await self.inject_write(wc, wl, a_dbe, bit, (bit + 5) % 72, True)
            mask = int(self.rng.integers(1, 0xFF))
            self.write(pc, pl, a_sbe, self.rand_word(), mask)
            self.write(pc, pl, a_dbe, self.rand_word(), mask, gap=8)
            await self.wait_idle(extra=12)
            self.read(rc, rl, a_sbe)
            self.read(rc, rl, a_dbe, gap=3)
            await self.wait_idle(extra=12)
            self.write(wc, wl, a_dbe, self.rand_word())
            self.read(rc, rl, a_dbe, gap=3)
            await self.wait_idle(extra=12)
