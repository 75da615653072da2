"""Software abort while halo fill operations are queued.

A job reads a small tile on each of the four channels with wide halo
margins (ten pad rows above and below, left and right pad bytes on every
row) and a nonzero pad byte, from slow memory, so that the DMA's fill unit
has operations of several channels waiting while it writes the pad bytes of
one. CTRL.abort comes a random number of cycles after the first pad write;
the test checks, from the DMA's scratchpad client port, that pad writes
were still owed when the abort reached the DMA (fewer DMA scratchpad writes
than pad words before it), so the stimulus is known to abort with fills
queued.

Checked against the abort rule of the architecture and the model: no DMA
scratchpad write is granted later than two cycles after the abort request
reached the DMA, up to 500 cycles after STATUS shows idle (a dropped fill operation must not
start later), SW_ABORT capture with the job id, irq_fault, ring 0 halted
with RING_CONS = RING_PROD, no completion record, STATUS idle, every burst
answered. After RING_CTRL.restart a clean job with halo padding and a copy
back to memory matches the model.
"""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from env.nh_base_test import NhBaseTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_ABORT_HALO = 0xAB0F
PAD_ROWS = 10
ROWS = 4
ROUNDS = 3


def _int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return 0


@pyuvm.test()
class TestAbortHalo(NhBaseTest):
    """CTRL.abort with halo fill operations queued."""

    SEED = SEED_ABORT_HALO
    CYCLE_LIMIT = 300_000
    RING_SIZES = (32, 16)

    def mem_config(self):
        return NhMemConfig(rd_lat=(150, 300), wr_lat=(5, 20))

    async def watch_dma_writes(self, state):
        """Cycles of granted DMA scratchpad writes (one entry per lane) and
        the first cycle of the abort request."""
        top = self.dut.u_top
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if _int(top.abort_req) and state.get("abort_cycle") is None:
                state["abort_cycle"] = self.cycle
            granted = _int(top.dma_req_valid) & _int(top.dma_req_ready) & _int(top.dma_req_write)
            for _ in range(bin(granted).count("1")):
                state["writes"].append(self.cycle)

    def halo_loads(self, job, spad_base, chans=(0, 1, 2, 3), pad_byte=0x5A):
        """One padded tile per channel; returns (descriptors, pad words)."""
        beat = self.cfg.beat_bytes
        row = 8 * beat
        left, right = 2 * beat, 2 * beat
        out_row = left + row + right
        out_rows = PAD_ROWS + ROWS + PAD_ROWS
        body = []
        pad_words = 0
        spad = spad_base
        for chan in chans:
            src = self.builder.put(self.fill_random(row * ROWS))
            body.append(D.dma(job, chan, "rd", src, spad, row, rows=ROWS, mem_rs=row,
                              spad_rs=out_row, pad=(PAD_ROWS, PAD_ROWS, left, right),
                              pad_byte=pad_byte, max_len=3))
            pad_words += (out_rows * out_row - ROWS * row) // 8
            spad += out_rows * out_row
        return body, pad_words, spad

    async def body(self):
        job = 0x31
        for rnd in range(ROUNDS):
            job = await self.aborted_run(rnd, job)
            job = await self.clean_run(job)

    async def aborted_run(self, rnd, job):
        what = f"round {rnd} (job {job:#x})"
        body, pad_words, _ = self.halo_loads(job, 0, pad_byte=0x40 + rnd)
        descs, rec = self.builder.job(job, body)
        self.model.abort_job(job, src=D.FLT_SW_ABORT)
        self.env.irq.clear()
        state = {"writes": []}
        task = cocotb.start_soon(self.watch_dma_writes(state))
        await self.submit(0, descs)
        for _ in range(20000):
            if state["writes"]:
                break
            await self.cycles(1)
        self.sb.expect(bool(state["writes"]), f"{what}: no pad write started")
        await self.cycles(int(self.rng.integers(0, 200)))
        await self.regs.wr(D.REG_CTRL, 0x3)
        abort_point = self.cycle
        _, ring_st = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        # Long enough for a dropped operation to come back, if it did.
        await self.cycles(500)
        task.cancel()
        self.model.run()
        abort_cycle = state.get("abort_cycle")
        self.sb.expect(abort_cycle is not None, f"{what}: abort_req never seen")
        abort_cycle = abort_point if abort_cycle is None else abort_cycle
        before = [c for c in state["writes"] if c <= abort_cycle]
        late = [c for c in state["writes"] if c > abort_cycle + 2]
        self.logger.info(f"{what}: abort at cycle {abort_cycle}, {len(before)} DMA scratchpad "
                         f"writes before it, {pad_words} pad words in the job, {len(late)} "
                         "writes after it")
        self.sb.expect(0 < len(before) < pad_words,
                       f"{what}: {len(before)} of {pad_words} pad words written before the "
                       "abort: no fill was owed, the stimulus did not cover the case")
        self.sb.expect(not late, f"{what}: {len(late)} DMA scratchpad writes after the abort, "
                       f"first at cycle {late[:1]}")
        self.sb.expect(ring_st == D.RING_ST_HALTED, f"{what}: ring 0 state {ring_st}")
        await self.check_ring_regs((0, ))
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote its completion record")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, f"{what}: irq_fault low")
        self.sb.expect(self.mem.outstanding() == 0, f"{what}: bursts left without a response")
        await self.check_fault_record(f"{what}: fault record")
        self.check_memory(f"{what}: memory")
        await self.clear_faults()
        await self.restart_ring(0)
        return job + 1

    async def clean_run(self, job):
        """Halo loads on two channels, then the tiles copied back to memory."""
        body, _, end = self.halo_loads(job, 0, chans=(1, 2), pad_byte=0x33)
        dst = self.builder.alloc(end)
        body.append(D.dma(job, 3, "wr", dst, 0, end, fence=True))
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        _, ring_st = await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(ring_st != D.RING_ST_HALTED, f"clean job {job:#x} halted ring 0")
        self.check_record(rec, job, D.ST_OK)
        self.check_memory(f"memory after the clean job {job:#x}")
        return job + 1
