"""Read error on a later beat (Descriptors, DMA status: a failed read burst
writes none of its data): the memory answers OKAY on the first beat of a
burst and SLVERR (or DECERR) from its second beat on. The descriptor must
complete with the error status and one DMA_RD event with the burst's
AxADDR, and no byte of that burst may reach the scratchpad. The DMA unit
page lists this case as a limitation of this release (beats before the
first errored one are written); the test checks the specification."""

import pyuvm
from cocotbext.axi.constants import AxiResp

from dma_base_test import DmaBaseTest
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_RD_LATE_ERROR = 0x1A7E


@pyuvm.test()
class TestDmaRdLateError(DmaBaseTest):
    """SLVERR/DECERR from the second beat: no data of the burst written."""

    SEED = SEED_RD_LATE_ERROR

    def late_error_shim(self, table):
        """Wrap the memory agent's R source so that bursts starting in
        ``table`` (AxADDR -> response) answer it from their second beat."""
        agent = self.env.mem
        send = agent.r.send_nowait

        def send_nowait(beat):
            burst = agent._cur_rd
            if burst is not None and burst["next"] >= 1:
                resp = table.get(burst["addr"])
                if resp is not None:
                    beat.rresp = resp
                    beat.rdata = 0
            send(beat)

        agent.r.send_nowait = send_nowait

    async def body(self):
        beat = self.p.beat
        table = {}
        self.late_error_shim(table)
        for k, (kind, resp) in enumerate((("slverr", AxiResp.SLVERR),
                                          ("decerr", AxiResp.DECERR))):
            rb = 4 * beat
            rows = 3
            mem_rs = 4096
            mem = self.mem_alloc(mem_rs * rows + 4096, 4096) + 2 * beat
            row = mem + mem_rs
            table[row] = resp
            self.sb.extra_errors.append((row, row + 1, kind, "read"))
            spad = self.spad_alloc(rb * rows + 32, 8)
            await self.spad_fill(spad, spad + rb * rows)
            res = self.submit(D.dma(0xF0 + k, k, D.DIR_RD, mem, spad, rb, rows=rows,
                                    mem_rs=mem_rs, spad_rs=rb))
            assert res.info == row
            await self.wait_done()
