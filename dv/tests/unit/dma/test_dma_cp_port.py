"""Command processor memory port (Command processor memory port): while the
four channels move data, the port reads descriptor-sized blocks (one
descriptor and bursts of up to four, never across 4 KiB) and writes 16-byte
completion records with their strobes. Reads must return the memory
contents beat by beat with RLAST on the last beat and OKAY; writes must land
with their strobes and answer OKAY. Its bursts use read ID RD_BURSTS and write
ID WR_BURSTS. A read of an SLVERR region and a write to a DECERR region
pass the response through."""

import numpy as np
import pyuvm

from dma_base_test import DmaBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_CP_PORT = 0xC9


@pyuvm.test()
class TestDmaCpPort(DmaBaseTest):
    """Descriptor reads and record writes beside channel traffic."""

    SEED = SEED_CP_PORT

    async def channel_traffic(self):
        beat = self.p.beat
        for k in range(12):
            ch = k % 4
            direction = D.DIR_RD if k % 2 == 0 else D.DIR_WR
            rb = int(self.rng.integers(1, 4 * beat))
            rows = int(self.rng.integers(1, 6))
            mem = self.mem_alloc(rows * 2 * rb + 64) + int(self.rng.integers(0, beat))
            spad = self.spad_alloc(rows * rb + 64, 8) + int(self.rng.integers(0, 8))
            if direction == D.DIR_WR:
                await self.spad_fill(spad, spad + rows * rb)
            self.submit(D.dma(0xA0 + k, ch, direction, mem, spad, rb, rows=rows,
                              mem_rs=2 * rb, spad_rs=rb))

    async def cp_read(self, addr, nbytes, want=D.RESP_OKAY):
        beat = self.p.beat
        beats = max(1, nbytes // beat)
        got = await self.env.cp.read(addr, beats)
        if len(got) != beats:
            self.sb.error(f"cp read {addr:#x}: {len(got)} beats, expected {beats}")
            return
        for n, (data, last, resp) in enumerate(got):
            if last != int(n == beats - 1) or resp != want:
                self.sb.error(f"cp read {addr:#x} beat {n}: last {last} resp {resp}")
            exp = int.from_bytes(self.sb.mem[addr + n * beat: addr + (n + 1) * beat].tobytes(),
                                 "little")
            if want == D.RESP_OKAY and data != exp:
                self.sb.error(f"cp read {addr:#x} beat {n}: data differs from memory")
        self.cp_reads.append((addr, beats))

    async def cp_write(self, addr, want=D.RESP_OKAY):
        """A 16-byte record at a 16-byte aligned address."""
        beat = self.p.beat
        rec = self.rng.integers(0, 256, size=16, dtype=np.uint8)
        base = addr - addr % beat
        beats = max(1, 16 // beat)
        data = 0
        strb = 0
        for i in range(16):
            off = addr + i - base
            data |= int(rec[i]) << (8 * off)
            strb |= 1 << off
        resp = await self.env.cp.write(base, beats, data, strb)
        if resp != want:
            self.sb.error(f"cp write {addr:#x}: BRESP {resp}, expected {want}")
        if want == D.RESP_OKAY:
            self.sb.mem[addr:addr + 16] = rec
        else:
            self.sb.mem_undet[addr:addr + 16] = True
        self.cp_writes.append((base, beats))

    async def body(self):
        self.cp_reads = []
        self.cp_writes = []
        beat = self.p.beat
        await self.channel_traffic()
        area = self.mem_alloc(64 * 4096, 4096)
        for k in range(24):
            ndesc = 1 + k % 4
            slot = int(self.rng.integers(0, 64 - ndesc))
            page = area + (k % 60) * 4096
            addr = page + slot * 64
            await self.cp_read(addr, 64 * ndesc)
            await self.cp_write(area + 60 * 4096 + 16 * k)
        err = self.mem_alloc(2 * 4096, 4096)
        self.mem_cfg.add_error(err, err + 64, "slverr", "read")
        self.mem_cfg.add_error(err + 4096, err + 4096 + 64, "decerr", "write")
        await self.cp_read(err, 64, want=D.RESP_SLVERR)
        await self.cp_write(err + 4096, want=D.RESP_DECERR)
        await self.wait_done()
        axi = self.env.axi
        got_r = sorted((a[3], a[4]) for a in axi.ar if a[2] == self.p.cp_rd_id)
        got_w = sorted((a[3], a[4]) for a in axi.aw if a[2] == self.p.cp_wr_id)
        if got_r != sorted(self.cp_reads):
            self.sb.error(f"AR with ID {self.p.cp_rd_id}: {len(got_r)}, expected "
                          f"{len(self.cp_reads)} command processor reads")
        if got_w != sorted(self.cp_writes):
            self.sb.error(f"AW with ID {self.p.cp_wr_id}: {len(got_w)}, expected "
                          f"{len(self.cp_writes)} command processor writes")
        if self.env.cp.stray:
            self.sb.error(f"{len(self.env.cp.stray)} command processor beats or responses "
                          "without a request")

