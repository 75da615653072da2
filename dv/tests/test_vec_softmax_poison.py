"""A double-bit ECC error in an operand word of SOFTMAX and LAYERNORM, against
the model and the specification (Descriptors, jobs and numerics, "VECTOR
commands", status POISON; the vector unit page, "Row operations: SOFTMAX
and LAYERNORM", "Poison").

SPAD_DBE is set to log and masked, so that the vector unit's POISON decides
what happens. Job one loads the function table. Then, per case, the ECC
injection (INJ_CTRL word mode, two bits) is armed on one operand word
before the job that brings the operands in writes it, and the job runs the
operation over ROWS rows of COLS FP32 elements (a partial last vector)
into an output filled with known bytes, then copies the output to memory:

* SOFTMAX, a word of A in row 3 (POISON at log);
* LAYERNORM, a word of A in row 2 (POISON at log);
* LAYERNORM, a word of the ``gamma``/``beta`` pairs, first read by row 0's
  third pass (POISON at log);
* SOFTMAX, a word of A in row 4, with POISON at abort severity (the
  default): the job aborts.

Checks at log severity: the record's status is POISON; FLT_STATUS holds
SPAD_DBE and POISON and nothing else; the POISON count rises; irq_fault
rises; the first-error capture is the scratchpad's SPAD_DBE (client VEC,
the word) or the vector unit's POISON (the job, the word's byte address);
rows before the poisoned row are the model's (written before it); every
later row keeps its old bytes and, since every pass reads the whole row,
so does the poisoned row of A (its first pass stops the command); for the
poisoned pair each byte of row 0 is the model's or the old one and the
other rows keep the old bytes; no write of the vector unit is granted
after the POISON completion; STATUS goes idle. At abort severity: ring 0
halts, no completion record, no write of the vector unit granted from the
cycle ``abort_req`` rises, no AXI write of the job lands after it,
FLT_STATUS and the capture as at log severity, the ring registers the
model's. After
each case a clean SOFTMAX and LAYERNORM over the same shapes match the
model bit for bit (the next command is correct). The model has no poison:
after the checks of a poisoned job its memory image takes the bytes the
design wrote.
"""

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge

from env.nh_att_ext_test import NhAttExtTest
from env.nh_base_test import with_sev
from env.nh_matmul_mode_test import NhMatmulModeTest
from env.nh_mem_config import NhMemConfig
from env.nh_spad_write_monitor import NhSpadWriteMonitor
from model import nh_desc as D
from model import nh_vec as V

CONFIGS = ("smallcell",)
SEED_VEC_SOFTMAX_POISON = 0x7E5F
INFO_CLIENT_LSB = 37
SEV_LOG = 0
SEV_ABORT = 1
ROWS = 6
A_ADDR = 0x0000
P_ADDR = 0x0800
C_ADDR = 0x0C00


@pyuvm.test()
class TestVecSoftmaxPoison(NhAttExtTest):
    """Poisoned SOFTMAX and LAYERNORM operands: POISON, nothing written after."""

    SEED = SEED_VEC_SOFTMAX_POISON
    CYCLE_LIMIT = 500_000
    RING_SIZES = (32, 16)
    TABLE_REGIONS = 0xF

    def build_phase(self):
        # All four regions of the function table (2 KiB) sit at the top of
        # the data area. The test's own tensors lie below the table image; the
        # attention regions that NhAttExtTest checks against the table are
        # not used.
        NhMatmulModeTest.build_phase(self)
        self.table_sp = (self.data_top - 8 * D.FTAB_WORDS) // 64 * 64
        if self.table_sp < C_ADDR + ROWS * self.stride:
            raise ValueError("the test's scratchpad regions overlap the table image")

    def mem_config(self):
        return NhMemConfig(rd_lat=(2, 16), wr_lat=(2, 16))

    @property
    def cols(self):
        return 4 * self.cfg.vec_lanes + 3

    @property
    def stride(self):
        return -(-4 * self.cols // 8) * 8

    def descriptor(self, job, op):
        cols = self.cols
        if op == "softmax":
            return V.vec(job, op, ROWS, cols, A_ADDR, self.stride, C_ADDR, self.stride,
                         scale=0.5, fence=True)
        return V.vec(job, op, ROWS, cols, A_ADDR, self.stride, C_ADDR, self.stride, p=P_ADDR,
                     scale=float(np.float32(1.0 / cols)), bias=1e-5, fence=True)

    def job_body(self, job, op):
        """Operands in, the operation, the output out: (body, old output
        bytes, output memory address)."""
        x = self.fp32_values((ROWS, self.stride // 4))
        pairs = (self.rng.normal(size=(self.cols, 2)) * 0.5 + [1.0, 0.0]).astype("<f4")
        old = bytes(self.fill_random(ROWS * self.stride))
        body = [self.bytes_in(job, 0, x.tobytes(), A_ADDR),
                self.bytes_in(job, 1, pairs.tobytes(), P_ADDR),
                self.bytes_in(job, 2, old, C_ADDR),
                D.fence(job), self.descriptor(job, op)]
        out, mem = self.spad_out(job, 3, C_ADDR, ROWS * self.stride, fence=True)
        body.append(out)
        return body, old, mem

    def fp32_values(self, shape):
        vals = self.rng.normal(size=shape) * np.exp2(self.rng.integers(-3, 4, size=shape))
        return vals.astype("<f4")

    async def arm(self, byte):
        word = byte >> 3
        bit0 = int(self.rng.integers(0, 72))
        bit1 = int((bit0 + self.rng.integers(1, 72)) % 72)
        await self.regs.wr(D.REG_INJ_ADDR, word)
        await self.regs.wr(D.REG_INJ_CTRL, 0x1 | 0x4 | bit0 << 8 | bit1 << 16)
        return word

    async def watch_abort(self):
        edge = FallingEdge(self.dut.clk)
        while self.abort_rise is None:
            await edge
            if int(self.dut.u_top.abort_req.value):
                self.abort_rise = self.env.clocks.cycle - 1

    async def check_capture(self, what, job, word):
        got = await self.fault_record()
        need = 1 << D.FLT_SPAD_DBE | 1 << D.FLT_POISON
        self.sb.expect(got["status"] == need, f"{what}: FLT_STATUS {got['status']:#x}, "
                       f"expected {need:#x}")
        fields = {k: got[k] for k in ("valid", "src", "job", "info")}
        dbe = {"valid": 1, "src": D.FLT_SPAD_DBE, "job": job,
               "info": (D.SC_VEC << INFO_CLIENT_LSB) | word}
        poison = {"valid": 1, "src": D.FLT_POISON, "job": job, "info": word << 3}
        self.sb.expect(fields in (dbe, poison),
                       f"{what}: capture {fields}, expected {dbe} or {poison}")
        self.logger.info(f"{what}: fault record {got}")

    async def poisoned_log(self, job, op, row, byte, pair=False):
        """One poisoned job at log severity."""
        what = f"{op}: poisoned {'pair' if pair else 'A'} word (row {row}, byte {byte:#x})"
        await self.clear_faults()
        self.env.irq.clear()
        count0 = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_POISON)
        word = await self.arm(byte)
        body, old, mem = self.job_body(job, op)
        spad_mon = NhSpadWriteMonitor(self.dut, self.env.clocks, ("vec", )).start()
        self.engines.clear()
        rec, state = await self.run_job(job, body)
        await self.wait_status_idle()
        await self.wait_quiet()
        spad_mon.stop()
        self.model.run()
        self.sb.expect(state != D.RING_ST_HALTED, f"{what}: ring 0 halted (POISON at log)")
        inj = await self.regs.rd(D.REG_INJ_CTRL)
        self.sb.expect(inj & 1 == 0, f"{what}: INJ_CTRL.arm still set after the job")
        self.check_record(rec, job, D.ST_POISON)
        vec = [s for s in self.engines.spans(D.ENG_VECTOR) if s[2] == D.OP_VEC]
        self.sb.expect(len(vec) == 1 and vec[0][3] == D.ST_POISON,
                       f"{what}: VECTOR completions {vec}, expected one with POISON")
        if vec:
            late = spad_mon.after(vec[0][1])["vec"]
            self.sb.expect(not late, f"{what}: {len(late)} vector-unit writes after the "
                           f"POISON completion, first at {late[:1]}")
        await self.check_capture(what, job, word)
        count = await self.regs.rd(D.REG_FLT_COUNT0 + 4 * D.FLT_POISON)
        self.sb.expect(count > count0, f"{what}: POISON count {count0} -> {count}")
        self.sb.expect(self.env.irq.level["irq_fault"] == 1, f"{what}: irq_fault low")
        dut = np.frombuffer(self.mem.read_bytes(mem, ROWS * self.stride), np.uint8)
        mod = np.frombuffer(self.model.read(mem, ROWS * self.stride), np.uint8)
        prev = np.frombuffer(old, np.uint8)
        width = 4 * self.cols
        for r in range(ROWS):
            sl = slice(r * self.stride, r * self.stride + width)
            if r < row:
                self.sb.expect(np.array_equal(dut[sl], mod[sl]),
                               f"{what}: row {r} (before the poisoned row) is not the model's")
            elif r == row and pair:
                ok = bool(np.all((dut[sl] == mod[sl]) | (dut[sl] == prev[sl])))
                self.sb.expect(ok, f"{what}: a byte of row {r} is neither the model's nor "
                               "the old one")
            else:
                self.sb.expect(np.array_equal(dut[sl], prev[sl]),
                               f"{what}: row {r} written (the poisoned row or after it)")
        # The model has no poison: it takes the design's bytes from here on.
        self.model.write(mem, self.mem.read_bytes(mem, ROWS * self.stride))
        self.model.write(rec, self.mem.read_bytes(rec, D.REC_BYTES))
        self.model.spad_write(C_ADDR, self.mem.read_bytes(mem, ROWS * self.stride))
        self.check_memory(f"{what}: memory")
        await self.clear_faults()
        self.env.irq.clear()
        if state == D.RING_ST_HALTED:
            await self.restart_ring(0)

    async def poisoned_abort(self, job, op, row, byte):
        """One poisoned job at abort severity: the job aborts."""
        what = f"{op}: poisoned A word (row {row}) at abort severity"
        await self.reg_wr(D.REG_FLT_SEV0, with_sev(self.sev0, D.FLT_POISON, SEV_ABORT))
        await self.clear_faults()
        self.env.irq.clear()
        word = await self.arm(byte)
        body, _, mem = self.job_body(job, op)
        descs, rec = self.builder.job(job, body)
        self.model.abort_job(job, src=D.FLT_POISON, info=word << 3)
        spad_mon = NhSpadWriteMonitor(self.dut, self.env.clocks, ("vec", )).start()
        self.abort_rise = None
        watcher = cocotb.start_soon(self.watch_abort())
        await self.submit(0, descs)
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        watcher.cancel()
        spad_mon.stop()
        self.model.run()
        self.sb.expect(state == D.RING_ST_HALTED, f"{what}: ring 0 state {state}")
        self.sb.expect(self.abort_rise is not None, f"{what}: abort_req never rose")
        if self.abort_rise is not None:
            late = spad_mon.after(self.abort_rise - 1)["vec"]
            self.sb.expect(not late, f"{what}: {len(late)} vector-unit writes from the cycle "
                           f"abort_req rose ({self.abort_rise}), first at {late[:1]}")
            self.check_no_write_after(self.abort_rise, what,
                                      [(mem, mem + ROWS * self.stride), (rec, rec + 16)])
        self.sb.expect(self.mem.read_bytes(rec, D.REC_BYTES) == bytes(D.REC_BYTES),
                       f"{what}: a completion record was written")
        await self.check_capture(what, job, word)
        await self.check_ring_regs()
        self.check_memory(f"{what}: memory")
        await self.clear_faults()
        self.env.irq.clear()
        await self.restart_ring(0)
        self.model.run()
        await self.reg_wr(D.REG_FLT_SEV0, self.sev0)

    async def clean(self, job):
        """A clean SOFTMAX and LAYERNORM: both the model's, bit for bit."""
        for op in ("softmax", "layernorm"):
            body, _, _ = self.job_body(job, op)
            rec, state = await self.run_job(job, body)
            self.model.run()
            self.sb.expect(state != D.RING_ST_HALTED, f"clean {op}: ring 0 halted")
            if state == D.RING_ST_HALTED:
                await self.restart_ring(0)
            exp = next((x.status for x in self.model.records if x.addr == rec), None)
            self.sb.expect(exp == D.ST_OK, f"clean {op}: model status {exp}, expected OK")
            self.check_record(rec, job, D.ST_OK)
            self.check_memory(f"memory after the clean {op} (job {job:#x})")
            job += 1
        return job

    async def body(self):
        await self.reg_wr(D.REG_FLT_MASK, 0xFFFFFFFF & ~(1 << D.FLT_SPAD_DBE))
        self.sev0 = with_sev(with_sev(D.SEV0_RESET, D.FLT_SPAD_DBE, SEV_LOG), D.FLT_POISON,
                             SEV_LOG)
        await self.reg_wr(D.REG_FLT_SEV0, self.sev0)
        job = 0x41
        rec, state = await self.run_job(job, self.table_descs(job))
        self.sb.expect(state != D.RING_ST_HALTED, "the table load halted ring 0")
        self.check_all("memory after the table load")
        job += 1
        n = self.cfg.vec_lanes
        st = self.stride
        await self.poisoned_log(job, "softmax", 3, A_ADDR + 3 * st + 4 * (n + 1))
        job = await self.clean(job + 1)
        await self.poisoned_log(job, "layernorm", 2, A_ADDR + 2 * st + 4 * (2 * n))
        job = await self.clean(job + 1)
        await self.poisoned_log(job, "layernorm", 0, P_ADDR + 8 * (n + 2), pair=True)
        job = await self.clean(job + 1)
        await self.poisoned_abort(job, "softmax", 4, A_ADDR + 4 * st + 4 * 3)
        await self.clean(job + 1)
