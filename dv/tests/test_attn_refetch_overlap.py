"""A low-plane refetch held back by thousands of cycles while the other
heads go on (the requirements: "issues low-plane refetch and recompute
without stalling other heads"), against the model.

A NIBBLE ATTN over every head whose threshold flags one head's row only
(chosen between the two largest high-plane normalizers of the case). The
memory agent holds every low-plane read burst without an answer (for the
model the memory is only slow); HOLD cycles after the first of them it
answers them. Checks: the command has not completed while the bursts are
held; over the hold, the ARRAY engine's busy-cycle counter (PERF_BUSY of
ARRAY) grows by at least half of the cycles the unflagged heads' PV needs
at the grouped mode's rate (D/ARRAY_ROWS row blocks of T' k-steps per
head); after the release, O and the table image match the model.
"""

import numpy as np
import pyuvm

from env.nh_attn_test import NhAttnTest, f32_bits
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell",)
SEED_ATTN_OVERLAP = 0x0E1A
HOLD = 4000


@pyuvm.test()
class TestAttnRefetchOverlap(NhAttnTest):
    """Held low-plane refetch: the other heads keep the array busy."""

    SEED = SEED_ATTN_OVERLAP
    CYCLE_LIMIT = 600_000

    def mem_config(self):
        return NhMemConfig(rd_lat=(8, 20), wr_lat=(4, 12))

    async def body(self):
        await self.load_table()
        cfg = self.cfg
        h, dim, t = cfg.max_heads, 32, 32
        c = self.random_case(h, dim, t, nibble=True, imp=True,
                             scale=float(np.float32(1.0 / (np.sqrt(dim) * 300.0))))
        for x in range(h):
            c.q[0, x] = c.q[0, x] // (1 + 3 * x)
        l_rows = self.pass1_l(c)
        order = np.argsort(l_rows)
        c.l_thr = f32_bits((float(l_rows[order[-1]]) + float(l_rows[order[-2]])) / 2)
        flagged = int(order[-1])
        self.place(c)
        self.mem_cfg.add_error(c.klo_mem, c.klo_mem + c.t * c.k_ts, "drop", "read")
        job = 0x51
        body = [D.imp_clear(job, t, h, 0)] + self.attn_descs(job, c) + self.outputs_out(job, c)
        descs, rec = self.builder.job(job, body)
        await self.submit(0, descs)
        self.engines.clear()
        # Wait for the first held low-plane burst.
        start, polls = self.cycle, 0
        while not [b for b in self.mem.rd_log if b["kind"] == "drop"]:
            polls += 1
            if self.cycle - start > 200_000:
                break
            if polls % 64 == 0 and (await self.ring_state(0))[1] != D.RING_ST_RUNNING:
                break  # the job ended (or halted) without a low-plane read
            await self.cycles(4)
        held = [b for b in self.mem.rd_log if b["kind"] == "drop"]
        self.sb.expect(bool(held), "no low-plane read burst was issued")
        busy0 = await self.regs.rd(self.perf(D.ENG_ARRAY))
        t0 = self.cycle
        await self.cycles(HOLD)
        busy1 = await self.regs.rd(self.perf(D.ENG_ARRAY))
        t1 = self.cycle
        attn_done = self.engines.spans(D.ENG_ATTN)
        self.sb.expect(not attn_done, f"the ATTN completed while its refetch was held: "
                       f"{attn_done}")
        rows = cfg.array_rows
        pv_cycles = (h - 1) * (dim // rows) * (-(-t // rows) * rows)
        grown = busy1 - busy0
        self.logger.info(f"flagged head {flagged}; during {t1 - t0} held cycles the ARRAY was "
                         f"busy {grown} cycles (unflagged heads' PV: {pv_cycles} cycles)")
        self.sb.expect(grown >= pv_cycles // 2, f"ARRAY busy {grown} cycles during the hold, "
                       f"below half of the {pv_cycles} cycles of the other heads' PV")
        self.mem_cfg.errors.clear()
        for burst in [b for b in self.mem.rd_log if b["kind"] == "drop"]:
            self.mem.release(burst, latency=10)
        _, state = await self.wait_ring(0)
        await self.wait_quiet()
        self.model.run()
        self.sb.expect(state != D.RING_ST_HALTED, "the job halted ring 0")
        exp = next((r.status for r in self.model.records if r.addr == rec), None)
        self.sb.expect(exp == D.ST_OK, f"model status {exp}")
        self.check_record(rec, job, D.ST_OK)
        self.check_all("memory after the held refetch")
        res = self.attn_result()
        self.sb.expect(res is not None and int(res.flags.sum()) == 1,
                       f"model flags {None if res is None else res.flags.reshape(-1)}, one "
                       "flagged row expected")
