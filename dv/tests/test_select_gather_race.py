"""A layer's keep-list update racing the next layer's gather.

Three layers in one job, with no semaphore and no fence between a SELECT
and the commands that read its slot: each layer adds new scores (IMP_ADD),
selects k tokens into slot 0, and immediately a gather (DMA channel 1 or 2)
and a MATMUL (M = COUNT) name slot 0. The slot first holds a stale list of
other tokens, written by software. The memory agent adds random latency
and stalls, so the gather of one layer is still reading slot 0 when the
next layer's SELECT is ready to write it. The implicit hazards must order
every reader after the older SELECT and the next SELECT after the older
readers. Checks: each layer's gathered rows are exactly the rows of that
layer's keep list (computed here), each MATMUL wrote exactly COUNT rows,
and the memory image matches the model.
"""

import numpy as np
import pyuvm

from env.nh_mem_config import NhMemConfig
from env.nh_select_test import NhSelectTest, rank_select
from model import nh_desc as D
from model import nh_imp_model

CONFIGS = ("smallcell",)
SEED_RACE = 0x7ACE
TOKENS = 64
ROW = 16
LAYERS = 3


@pyuvm.test()
class TestSelectGatherRace(NhSelectTest):
    """SELECT, gather and MATMUL on one slot without semaphores."""

    SEED = SEED_RACE
    CYCLE_LIMIT = 400_000

    def mem_config(self):
        return NhMemConfig.stressed(rd_lat=(20, 120))

    async def body(self):
        rng = self.rng
        job = 0xD0
        kv = self.fill_random(TOKENS * 48)
        kv_mem = self.builder.put(kv)
        a = rng.integers(0, 256, (TOKENS, 8), dtype=np.uint8)
        b = rng.integers(-128, 128, (4, 8)).astype(np.int8)
        sa, sb, sp = 0x0000, 0x0200, 0x0240
        scores = [rng.random(TOKENS).astype(np.float32) for _ in range(LAYERS)]
        ks = [40, 23, 9]
        stale = sorted(int(i) for i in rng.choice(TOKENS, 50, replace=False))
        body = [D.imp_clear(job, TOKENS, 1, 0),
                self.bytes_in(job, 0, a.tobytes(), sa),
                self.bytes_in(job, 1, b.tobytes(), sb),
                self.bytes_in(job, 2, D.param_records(0, 0, 0, 0) * 4, sp),
                self.bytes_in(job, 3, D.keep_slot(stale, 1), self.slot_addr(0))]
        for layer in range(LAYERS):
            body.append(self.f32_in(job, layer % 4, scores[layer], 0x300 + 0x100 * layer))
        body.append(D.fence(job))
        g_addr = [0x600 + 0x400 * n for n in range(LAYERS)]
        c_addr = [0x1200 + 0x400 * n for n in range(LAYERS)]
        for layer in range(LAYERS):
            body += [D.imp_add(job, 0x300 + 0x100 * layer, 0, TOKENS),
                     D.select(job, 0, ks[layer]),
                     D.dma(job, 1 + layer % 2, "rd", kv_mem, g_addr[layer], ROW, rows=TOKENS,
                           mem_rs=48, spad_rs=ROW, max_len=1, gather=True, kl=0,
                           kl_tokens=True),
                     D.matmul(job, sa, sb, c_addr[layer], sp, TOKENS, 4, 8, 8, 8, 16,
                              a_signed=False, out_fmt="int32", bias=False, kl=0,
                              kl_tokens=True)]
        outs = []
        for layer in range(LAYERS):
            d_g, m_g = self.spad_out(job, 3, g_addr[layer], ks[layer] * ROW, fence=True)
            d_c, m_c = self.spad_out(job, 0, c_addr[layer], TOKENS * 16, fence=True)
            body += [d_g, d_c]
            outs.append((m_g, m_c))
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, "the race job halted its ring")
        acc = np.zeros(TOKENS, np.uint32)
        cand = [True] * TOKENS
        rows = kv.reshape(TOKENS, 48)[:, :ROW]
        for layer in range(LAYERS):
            acc = nh_imp_model.fp32_add(acc, scores[layer].view(np.uint32))
            kept = rank_select(acc, cand, ks[layer])
            cand = [i in kept for i in range(TOKENS)]
            m_g, m_c = outs[layer]
            got = np.frombuffer(self.mem.read_bytes(m_g, len(kept) * ROW), np.uint8)
            self.sb.expect(np.array_equal(got.reshape(-1, ROW), rows[kept]),
                           f"layer {layer}: gathered rows are not those of its keep list")
            self.logger.info(f"layer {layer}: k={ks[layer]}, kept {kept[:8]}...")
        self.check_all("memory after the racing layers")
        spans = self.select_spans()
        self.logger.info(f"SELECT-engine commands (issue, completion, opcode, status): {spans}")
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
