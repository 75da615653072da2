"""SLVERR on a K chunk and on a V chunk, and DECERR on a K chunk, in the
middle of a MANY (prefill) ATTN with KV_STREAM (keys and values streamed),
against the model, with back-pressure and reordering on every memory
channel.

The command: four heads of dimension 16, a keep list of 48 of 60 tokens,
two query blocks and a partial one, the causal mask on (so the blocks read
12, 16 and 17 positions: n_b grows with the block), KV_STREAM. The failing
row is one D-byte row (one kept token, one head) that the walk's pairs read
first in block 1, head 2 (the seventh pair): pairs run one after the
other, so the six earlier pairs have written their O rows and the failing
pair and the later ones write none (attention sequencer page, "Streamed
keys and values (KV_STREAM)", faults).

* SLVERR on a K chunk and on a V chunk, DECERR on a K chunk, default
  severities (DMA_RD aborts the job): ring 0 halted with the model's
  consumer index; FLT_STATUS holds DMA_RD, the
  first-error capture is DMA_RD with the job's id and the failing burst's
  AxADDR; the model's last event DMA_RD; no completion record; no write of
  the job after the failing burst's last beat; STATUS idle; then the error
  removed, RING_CTRL.restart and the same command again, whose O matches
  the model.
* V chunk with DMA_RD at log severity: the command completes with SLVERR
  and the job goes on to copy O out, so the memory image comparison sees
  the O rows of the six earlier pairs written and every other O row left
  with its fill; the model's fault record.

The low-plane refetch of the page's MANY has no streamed form: NIBBLE with
KV_STREAM is a descriptor error (test_attn_many_stream_desc_errors).
"""

import pyuvm

from env.nh_attn_many_test import NhAttnManyTest
from env.nh_base_test import with_sev
from env.nh_mem_config import NhMemConfig
from model import nh_attn_model as am
from model import nh_desc as D
from model import nh_dma_model

CONFIGS = ("smallcell",)
SEED_ATTN_MANY_STREAM_SLVERR = 0x5E5A
TOKENS = 60
KEPT = 48
BAD_BLOCK = 1
BAD_HEAD = 2


@pyuvm.test()
class TestAttnManyStreamSlverr(NhAttnManyTest):
    """SLVERR on streamed K and V chunks: fault record, idle, restart."""

    SEED = SEED_ATTN_MANY_STREAM_SLVERR
    CYCLE_LIMIT = 1_500_000
    ATTN_MANY = True

    def mem_config(self):
        return NhMemConfig.stressed()

    def make_case(self):
        cfg = self.cfg
        tokens = sorted(int(i) for i in self.rng.choice(TOKENS, KEPT, replace=False))
        nq = 2 * cfg.array_rows + 1
        c = self.random_many_case(cfg.max_heads, 16, TOKENS, nq, tokens=tokens, causal=True,
                                  q_pos0=8, kv_stream=True)
        return self.place_many(c)

    def bad_row(self, c, tensor):
        """(lo, hi) of the failing row: the first position that block
        BAD_BLOCK reads and block BAD_BLOCK - 1 does not, of head BAD_HEAD;
        it is one burst."""
        blocks = am.many_blocks(c.nq, c.kept_tokens, c.q_pos0, c.causal, self.cfg.array_rows)
        pos = blocks[BAD_BLOCK - 1][2]
        assert pos < blocks[BAD_BLOCK][2], blocks
        tok = c.tokens[pos]
        if tensor == "K":
            lo = c.k_mem + tok * c.k_ts + BAD_HEAD * c.dim
        else:
            lo = c.v_mem + tok * c.h * c.dim + BAD_HEAD * c.dim
        bursts = nh_dma_model.split_row(lo, c.dim, self.cfg.beat_bytes, 255,
                                        self.model.cfg.max_burst_beats)
        assert len(bursts) == 1, bursts
        return lo, lo + c.dim

    def job_body(self, job, c, fill):
        return self.many_descs(job, c, slot=0, fill_o=fill) + self.many_outputs_out(job, c)

    async def aborted(self, job, c, tensor, kind="slverr"):
        lo, hi = self.bad_row(c, tensor)
        self.inject_axi_error(lo, hi, kind, "read")
        what = f"{kind.upper()} on a {tensor} chunk"
        descs, rec = self.builder.job(job, self.job_body(job, c, True))
        dsts = [(rec, rec + D.REC_BYTES)] + list(self.out_ranges)
        first_rd = len(self.mem.rd_log)
        self.env.irq.clear()
        await self.submit(0, descs)
        _, state = await self.wait_ring(0)
        self.sb.expect(state == D.RING_ST_HALTED, f"{what}: ring 0 state {state}, the error "
                       "aborts the job")
        await self.wait_status_idle()
        await self.wait_quiet()
        self.model.run()
        got = await self.fault_record()
        beat = self.cfg.beat_bytes
        self.sb.expect(got["status"] >> D.FLT_DMA_RD & 1, f"{what}: FLT_STATUS "
                       f"{got['status']:#x} lacks DMA_RD")
        self.sb.expect(got["valid"] == 1 and got["job"] == job and got["src"] == D.FLT_DMA_RD
                       and got["info"] == lo - lo % beat,
                       f"{what}: first-error capture {got}, DMA_RD of job {job:#x} at "
                       f"{lo - lo % beat:#x}")
        await self.check_fault_record(f"{what}: fault record")
        fm = self.model.faults
        self.sb.expect(fm.events and fm.events[-1].src == D.FLT_DMA_RD
                       and fm.events[-1].info == lo - lo % beat, f"{what}: model events "
                       f"{fm.events[-3:]}")
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: the aborted job wrote its completion record")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, f"{what}: irq_fault not raised")
        failing = [b for b in self.mem.rd_log[first_rd:] if b["kind"] == kind]
        self.sb.expect(len(failing) >= 1, f"{what}: no burst answered {kind.upper()}")
        if failing:
            self.check_no_write_after(failing[0]["last_r"] + 200, what, dsts)
        await self.check_ring_regs()
        self.check_memory(f"memory after the {what}")
        # The error removed, the ring restarted, the same command again.
        self.mem_cfg.errors.clear()
        self.model.clear_axi_errors()
        await self.clear_faults()
        await self.restart_ring(0)
        self.model.run()
        await self.run_attn_job(job + 1, self.job_body(job + 1, c, True),
                                f"the job after the {what}")

    async def logged(self, job, c):
        """V chunk SLVERR with DMA_RD at log severity: the command completes
        with SLVERR, the job copies O out."""
        sev0 = await self.regs.rd(D.REG_FLT_SEV0)
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(sev0, D.FLT_DMA_RD, D.SEV_LOG))
        lo, hi = self.bad_row(c, "V")
        self.inject_axi_error(lo, hi, "slverr", "read")
        await self.run_attn_job(job, self.job_body(job, c, True),
                                "SLVERR on a V chunk at log severity", expect=D.ST_AXI_SLVERR)
        await self.check_fault_record("fault record after the logged SLVERR")
        self.mem_cfg.errors.clear()
        self.model.clear_axi_errors()
        await self.clear_faults()
        await self.reg_wr(D.REG_FLT_SEV0, sev0)

    async def body(self):
        await self.load_table()
        await self.aborted(0x41, self.make_case(), "K")
        await self.aborted(0x43, self.make_case(), "V")
        await self.aborted(0x45, self.make_case(), "K", kind="decerr")
        await self.logged(0x47, self.make_case())
