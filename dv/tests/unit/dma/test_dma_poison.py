"""Poisoned scratchpad data on a scratchpad-to-memory transfer (architecture,
Scratchpad: poisoned data is never written to memory; Fault sources,
POISON): a double-bit error is injected into one word of the source row.
The descriptor must complete with POISON and raise one POISON fault event
with its job and the AXI burst address the word was bound for; the W beat that carries
the word's bytes must have WSTRB zero, so memory keeps its old bytes there;
the bytes before it match the model. The scratchpad reports the DBE with
client DMA and the word address. The channel then completes a clean
transfer."""

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dma_base_test import DmaBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_POISON = 0x9015


@pyuvm.test()
class TestDmaPoison(DmaBaseTest):
    """Double-bit source word: POISON status, WSTRB zero, no memory write."""

    SEED = SEED_POISON

    async def inject_dbe(self, word):
        d = self.dut
        await RisingEdge(d.clk)
        d.inj_addr.value = word
        d.inj_bit0.value = 5
        d.inj_bit1.value = 44
        d.inj_double.value = 1
        d.inj_arm.value = 1
        await RisingEdge(d.clk)
        d.inj_arm.value = 0
        await ClockCycles(d.clk, 3)
        await self.env.spad.load(self.sb.spad, word * 8, word * 8 + 8)
        for _ in range(20):
            await RisingEdge(d.clk)
            if int(d.inj_done.value):
                return
        self.sb.error(f"inj_done missing for word {word:#x}")

    async def body(self):
        beat = self.p.beat
        for k, ch in enumerate((1, 3)):
            rb = 6 * beat + 3
            spad = self.spad_alloc(rb + 64, 8) + 2
            await self.spad_fill(spad, spad + rb)
            word = (spad + 3 * beat + 1) // 8
            await self.inject_dbe(word)
            mem = self.mem_alloc(rb + 2 * beat) + 5
            job = 0xD0 + k
            self.submit(D.dma(job, ch, D.DIR_WR, mem, spad, rb, max_len=1), poison_word=word)
            beat_addr = self.sb.poison_beat
            await self.wait_done()
            beats = [w for b in self.env.mem.wr_log for w in b["w"] if w[1] == beat_addr]
            if not beats or any(strb for _, _, strb in beats):
                self.sb.error(f"W beat at {beat_addr:#x} (poisoned word {word:#x}): {beats}")
            dbe = [e for e in self.env.faults.spad_events
                   if e[1] == D.FLT_SPAD_DBE and (e[2] >> 37) == D.SC_DMA
                   and e[2] & (self.p.spad_words - 1) == word]
            if not dbe:
                self.sb.error(f"no scratchpad DBE event for word {word:#x}: "
                              f"{self.env.faults.spad_events}")
            # The channel goes on.
            spad2 = self.spad_alloc(2 * beat + 8, 8)
            await self.spad_fill(spad2, spad2 + 2 * beat)
            self.submit(D.dma(job, ch, D.DIR_WR, self.mem_alloc(4 * beat) + 1, spad2, 2 * beat))
            await self.wait_done()
