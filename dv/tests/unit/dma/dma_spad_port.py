"""Testbench access to the scratchpad behind the DMA through the harness's
tb_* lanes (the vector client port of nh_spad): loads words from the model's
scratchpad image and reads words back, with the client port rules
(request held until granted, response NH_SPAD_RD_LAT cycles after the
grant)."""

import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from model import nh_desc as D


class DmaSpadPort(pyuvm.uvm_component):
    """Word accesses only; byte images are NumPy uint8 arrays."""

    def __init__(self, name, parent, dut, params):
        super().__init__(name, parent)
        self.dut = dut
        self.p = params
        dut.tb_req_valid.value = 0
        dut.tb_req_write.value = 0
        dut.tb_req_addr.value = 0
        dut.tb_req_wdata.value = 0
        dut.tb_req_wmask.value = 0

    async def _access(self, ops):
        """ops: list of (word, data or None). Returns {word: data} of reads."""
        n = self.p.tb_lanes
        aw = self.p.waddr_w
        lanes = [ops[i::n] for i in range(n)]
        pos = [0] * n
        pending = [[] for _ in range(n)]
        out = {}
        lat = D.SPAD_RD_LAT
        dut = self.dut
        cycle = 0
        while any(pos[i] < len(lanes[i]) for i in range(n)) or any(pending):
            await RisingEdge(dut.clk)
            valid = write = addr = wdata = 0
            for i in range(n):
                if pos[i] < len(lanes[i]):
                    word, data = lanes[i][pos[i]]
                    valid |= 1 << i
                    addr |= (word % self.p.spad_words) << (i * aw)
                    if data is not None:
                        write |= 1 << i
                        wdata |= data << (64 * i)
            dut.tb_req_valid.value = valid
            dut.tb_req_write.value = write
            dut.tb_req_addr.value = addr
            dut.tb_req_wdata.value = wdata
            dut.tb_req_wmask.value = (1 << (8 * n)) - 1
            await FallingEdge(dut.clk)
            ready = int(dut.tb_req_ready.value) & valid
            rsp = int(dut.tb_rsp_valid.value)
            for i in range(n):
                if pending[i] and pending[i][0][0] == cycle:
                    if not (rsp >> i) & 1:
                        raise AssertionError(f"scratchpad lane {i}: no response in time")
                    rdata = (int(dut.tb_rsp_rdata.value) >> (64 * i)) & ((1 << 64) - 1)
                    poison = (int(dut.tb_rsp_poison.value) >> i) & 1
                    out[pending[i][0][1]] = None if poison else rdata
                    pending[i].pop(0)
                if (ready >> i) & 1:
                    word, data = lanes[i][pos[i]]
                    if data is None:
                        pending[i].append((cycle + lat, word))
                    pos[i] += 1
            cycle += 1
        await RisingEdge(dut.clk)
        dut.tb_req_valid.value = 0
        return out

    async def load(self, image, lo, hi):
        """Write words covering byte range [lo, hi) from ``image``."""
        w0, w1 = lo // 8, (hi + 7) // 8
        ops = []
        for w in range(w0, w1):
            b = (w * 8) % self.p.spad_bytes
            ops.append((w, int.from_bytes(bytes(image[b:b + 8]), "little")))
        await self._access(ops)

    async def dump(self, lo, hi):
        """Bytes [lo, hi) (word-rounded inside) as uint8 array, and a mask of
        bytes whose word came back poisoned."""
        w0, w1 = lo // 8, (hi + 7) // 8
        out = await self._access([(w, None) for w in range(w0, w1)])
        data = bytearray()
        poison = []
        for w in range(w0, w1):
            v = out[w]
            data += (v or 0).to_bytes(8, "little")
            poison += [v is None] * 8
        off = lo - w0 * 8
        arr = np.frombuffer(bytes(data), dtype=np.uint8)[off:off + hi - lo]
        return arr, np.array(poison[off:off + hi - lo], dtype=bool)
