"""A multi-layer pruned job and its dense version (the shared body of the
pruned-layer tests).

Three layers of a small transformer block over T = 48 tokens of D = 16
INT8 features and H = 4 heads (smallcell). Layer inputs are token-major
tensors in memory; each layer gathers its rows, runs the QKV projection
(N = 3 H dh with the columns of head h contiguous, HEAD_N = 12), adds the
layer's token and head importance scores with IMP_ADD (standing in for the
attention sequencer's streams, which are not built), runs the FFN matmuls
(D -> 32 -> D, INT8 with requantization) and scatters its output rows into
the next layer's input tensor. Layer 1 runs dense (the warm-up); a head
SELECT and a token SELECT after it and after layer 2 prune the tokens to
32 and then 20 and the heads to 3 and then 2: later layers gather only
kept rows (keep list) and compute M = COUNT rows; with ``HEAD_MASK`` the
QKV projection also skips the columns of pruned heads (HM_N). The dense
version runs the same layers without keep lists, selects or head masks.

Checks: every record OK, the memory image (QKV outputs, layer outputs,
slots) against the model; the AR record shows no read of a pruned token's
row after the select that pruned it; the pruned job reads fewer bytes and
takes fewer cycles than the dense job. Bytes read and cycles (from the
completion records) of both are printed.
"""


import numpy as np

from env.nh_select_test import NhSelectTest, rank_select
from model import nh_desc as D
from model import nh_imp_model

T = 48
DM = 16
HEADS = 4
DH = 4
F = 32
LAYERS = 3
KEEP_T = (32, 20)
KEEP_H = (3, 2)
ROW_STRIDE = 64  # bytes between token rows of a layer tensor in memory
# Scratchpad layout (bytes)
SP_X = 0x0000  # gathered layer input, T rows of DM
SP_WQKV = 0x0300  # 3*HEADS*DH rows of DM (B stored [N][K])
SP_W1 = 0x0600  # F rows of DM
SP_W2 = 0x0800  # DM rows of F
SP_P = 0x0A00  # parameter records: QKV (48), W1 (32), W2 (16)
SP_QKV = 0x1000  # T rows of 48
SP_H1 = 0x1A00  # T rows of F
SP_Y = 0x2100  # T rows of DM
SP_SC = 0x2500  # token scores (T FP32) and head scores


class NhPrunedLayersTest(NhSelectTest):
    """Pruned three-layer job and its dense version; ``HEAD_MASK`` turns the
    QKV head mask (HM_N) of the pruned layers on."""

    CYCLE_LIMIT = 800_000
    HEAD_MASK = True

    def make_data(self):
        rng = self.rng
        n_qkv = 3 * HEADS * DH
        self.w = {
            "qkv": rng.integers(-128, 128, (n_qkv, DM)).astype(np.int8),
            "w1": rng.integers(-128, 128, (F, DM)).astype(np.int8),
            "w2": rng.integers(-128, 128, (DM, F)).astype(np.int8),
        }
        # Requantization to about 7 significant bits of the accumulator.
        self.p = {
            "qkv": D.param_records(rng.integers(-500, 500, n_qkv), 1 << 30, 8, 0),
            "w1": D.param_records(rng.integers(-500, 500, F), 1 << 30, 8, 0),
            "w2": D.param_records(rng.integers(-500, 500, DM), 1 << 30, 9, 0),
        }
        self.x0 = rng.integers(-128, 128, (T, DM)).astype(np.int8)
        self.tok_scores = [rng.random(T).astype(np.float32) for _ in range(LAYERS)]
        self.head_scores = [rng.random(HEADS).astype(np.float32) for _ in range(LAYERS)]

    def layer_tensors(self):
        """Memory tensors of the layer inputs (layer l reads tensor l and
        scatters into tensor l + 1, whose rows start as tensor l's)."""
        tensors = []
        rows = np.zeros((T, ROW_STRIDE), np.uint8)
        rows[:, :DM] = self.x0.view(np.uint8)
        for _ in range(LAYERS + 1):
            tensors.append(self.builder.put(rows.tobytes(), align=4096, offset=24))
        return tensors

    def job_body(self, job, pruned):
        n_qkv = 3 * HEADS * DH
        tensors = self.layer_tensors()
        body = [D.imp_clear(job, T, HEADS, 0),
                self.bytes_in(job, 0, self.w["qkv"].tobytes(), SP_WQKV),
                self.bytes_in(job, 1, self.w["w1"].tobytes(), SP_W1),
                self.bytes_in(job, 2, self.w["w2"].tobytes(), SP_W2),
                self.bytes_in(job, 3, self.p["qkv"] + self.p["w1"] + self.p["w2"], SP_P)]
        p_qkv, p_w1, p_w2 = SP_P, SP_P + 16 * n_qkv, SP_P + 16 * (n_qkv + F)
        outs = []
        for layer in range(LAYERS):
            keep = pruned and layer > 0
            kl = dict(kl=0, kl_tokens=True) if keep else {}
            klh = dict(kl=0, kl_tokens=True, kl_heads=True, hm_n=True, head_n=3 * DH) \
                if keep and self.HEAD_MASK else kl
            src, dst = tensors[layer], tensors[layer + 1]
            body.append(D.fence(job))
            if keep:
                body.append(D.dma(job, 0, "rd", src, SP_X, DM, rows=T, mem_rs=ROW_STRIDE,
                                  spad_rs=DM, gather=True, **kl))
            else:
                body.append(D.dma(job, 0, "rd", src, SP_X, DM, rows=T, mem_rs=ROW_STRIDE,
                                  spad_rs=DM))
            body += [self.f32_in(job, 1, self.tok_scores[layer], SP_SC),
                     self.f32_in(job, 2, self.head_scores[layer], SP_SC + 4 * T),
                     D.fence(job),
                     D.matmul(job, SP_X, SP_WQKV, SP_QKV, p_qkv, T, n_qkv, DM, DM, DM, n_qkv,
                              a_signed=True, **klh),
                     D.imp_add(job, SP_SC, 0, T),
                     D.imp_add(job, SP_SC + 4 * T, 0, HEADS, src="heads"),
                     D.matmul(job, SP_X, SP_W1, SP_H1, p_w1, T, F, DM, DM, DM, F,
                              a_signed=True, **kl),
                     D.fence(job),
                     D.matmul(job, SP_H1, SP_W2, SP_Y, p_w2, T, DM, F, F, F, DM,
                              a_signed=True, **kl),
                     D.fence(job)]
            d_qkv, m_qkv = self.spad_out(job, 1, SP_QKV, T * n_qkv)
            body.append(d_qkv)
            outs.append(m_qkv)
            if keep:
                body.append(D.dma(job, 2, "wr", dst, SP_Y, DM, rows=T, mem_rs=ROW_STRIDE,
                                  spad_rs=DM, scatter=True, **kl))
            else:
                body.append(D.dma(job, 2, "wr", dst, SP_Y, DM, rows=T, mem_rs=ROW_STRIDE,
                                  spad_rs=DM))
            if pruned and layer < LAYERS - 1:
                # Head select first: the token select's slot then carries the
                # new head mask in HEAD_MASK.
                body += [D.select(job, 1, KEEP_H[layer], src="heads"),
                         D.select(job, 0, KEEP_T[layer])]
        return body, tensors, outs

    def expected_keeps(self):
        """Token and head keep lists after layers 1 and 2 (rule computed here)."""
        tok = np.zeros(T, np.uint32)
        head = np.zeros(HEADS, np.uint32)
        cand_t, cand_h = [True] * T, [True] * HEADS
        keeps = []
        for layer in range(LAYERS - 1):
            tok = nh_imp_model.fp32_add(tok, self.tok_scores[layer].view(np.uint32))
            head = nh_imp_model.fp32_add(head, self.head_scores[layer].view(np.uint32))
            kh = rank_select(head, cand_h, KEEP_H[layer])
            kt = rank_select(tok, cand_t, KEEP_T[layer])
            cand_t = [i in kt for i in range(T)]
            cand_h = [i in kh for i in range(HEADS)]
            keeps.append((kt, kh))
        return keeps

    async def run_variant(self, job, pruned):
        body, tensors, outs = self.job_body(job, pruned)
        first_rd = len(self.mem.rd_log)
        self.engines.clear()
        rec, state = await self.run_job(job, body)
        self.sb.expect(state != D.RING_ST_HALTED, f"job {job} halted its ring")
        self.check_all(f"memory after the {'pruned' if pruned else 'dense'} job")
        bursts = self.mem.rd_log[first_rd:]
        nbytes = sum(b["beats"] for b in bursts) * self.cfg.beat_bytes
        cycles = int.from_bytes(self.mem.read_bytes(rec + 8, 8), "little")
        return nbytes, cycles, bursts, tensors

    def check_no_pruned_reads(self, bursts, tensors):
        """No read of a pruned token's row of a layer tensor after the
        select that pruned it (the tensors are read only by the gathers)."""
        keeps = self.expected_keeps()
        selects = [c for i, c, op, st in self.engines.spans(D.ENG_SELECT)
                   if op == D.OP_SELECT]
        self.sb.expect(len(selects) == 2 * (LAYERS - 1),
                       f"{len(selects)} SELECT completions seen, {2 * (LAYERS - 1)} issued")
        bad = 0
        beat = self.cfg.beat_bytes
        for n, (kt, _) in enumerate(keeps):
            if 2 * n + 1 >= len(selects):
                break
            after = selects[2 * n + 1]
            for b in bursts:
                if b["ar_cycle"] <= after:
                    continue
                for layer in range(n + 1, LAYERS):
                    base = tensors[layer]
                    lo = b["addr"] - b["addr"] % beat
                    hi = lo + b["beats"] * beat
                    for tok in range(T):
                        if tok in kt:
                            continue
                        r_lo, r_hi = base + tok * ROW_STRIDE, base + tok * ROW_STRIDE + DM
                        if lo < r_hi and r_lo < hi:
                            bad += 1
        self.sb.expect(bad == 0, f"{bad} reads of pruned token rows after their select")

    async def body(self):
        self.make_data()
        p_bytes, p_cycles, p_bursts, p_tensors = await self.run_variant(0x81, pruned=True)
        self.check_no_pruned_reads(p_bursts, p_tensors)
        keeps = self.expected_keeps()
        self.logger.info(f"keep lists: tokens {[len(k) for k, _ in keeps]}, heads "
                         f"{[h for _, h in keeps]}")
        d_bytes, d_cycles, _, _ = await self.run_variant(0x82, pruned=False)
        print(f"PRUNED LAYERS: pruned job {p_bytes} bytes read in {p_cycles} cycles, dense job "
              f"{d_bytes} bytes in {d_cycles} cycles ({100 * p_bytes / max(1, d_bytes):.1f}% of "
              f"the bytes, {100 * p_cycles / max(1, d_cycles):.1f}% of the cycles)")
        self.sb.expect(p_bytes < d_bytes, "the pruned job read no fewer bytes than the dense one")
        self.sb.expect(p_cycles < d_cycles, "the pruned job took no fewer cycles than the dense")
        self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
