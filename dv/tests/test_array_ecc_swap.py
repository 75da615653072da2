"""Double-bit ECC error in an operand word during a buffer swap.

A first job loads A, B and the parameter records of a MATMUL of two row
tiles; before it, the scratchpad's ECC injection (INJ_ADDR, INJ_CTRL: word
mode, two bits) is armed on one operand word, so the DMA's write of that word
stores it with a double-bit error. The second job runs the MATMUL and a
fenced DMA of the result to memory. Two placements of the error:

* A, the first word of row tile 1: the operand sequencer reads it ahead
  while tile 0 still feeds the array from the current half of the
  corner-turn register, for the half that becomes current at the swap on
  the tile boundary;
* B, group 3 of a column line of tile 0: read ahead while an earlier group
  of the tile is emitted, for a swap inside the tile.

A read-only monitor confirms that the poisoned word was read while k-steps
were entering the array, that is while the other half was current. Checked
against the specification: the job aborts (ring halted, RING_CONS =
RING_PROD, no completion record, irq_fault); the first-error capture is the
scratchpad's SPAD_DBE (client OPA or OPB, the word address and the running
job's id) or the operand sequencer's
POISON (the job, the byte address); FLT_STATUS holds SPAD_DBE; ECC_DBE_COUNT
counts it; the injection disarmed; the vector unit writes no row of a tile
that started after the poisoned read and nothing after the abort, and no
AXI write lands (the result DMA never runs); STATUS returns to idle. After
RING_CTRL.restart a clean job with the same shape matches the model and
onnxruntime.
"""

import pyuvm

from env.nh_array_case import NhArrayCase
from env.nh_array_test import NhArrayTest
from env.nh_mem_config import NhMemConfig
from model import nh_desc as D

CONFIGS = ("smallcell", "macrocell")
SEED_ECC_SWAP = 0xECC5
FLT_INFO_CLIENT_LSB = 37


@pyuvm.test()
class TestArrayEccSwap(NhArrayTest):
    """Poisoned operand word at a buffer swap aborts the job cleanly."""

    SEED = SEED_ECC_SWAP
    CYCLE_LIMIT = 300_000

    def mem_config(self):
        return NhMemConfig.stressed(rd_lat=(2, 12), wr_lat=(1, 8))

    def shape(self):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        return dict(m=2 * rows, n=cols, k=64, a_kmajor=False, b_kmajor=False, out_fmt="int8")

    async def body(self):
        job = 1
        for side in ("a", "b"):
            job = await self.poisoned_run(side, job)
            job = await self.clean_run(job)

    # ------------------------------------------------------------ one abort
    async def poisoned_run(self, side, job):
        p = NhArrayCase.params("matmul", self.rng, self.cfg, **self.shape())
        case = NhArrayCase("matmul", self.rng, p)
        case.place(self.builder, 0, self.cfg.spad_bytes)
        if side == "a":
            byte = case.a_spad + self.cfg.array_rows * case.a_stride
            client = D.SC_OPA
        else:
            byte = case.b_spad + 2 * case.b_stride + 3 * 8
            client = D.SC_OPB
        word = byte >> 3
        bit0 = int(self.rng.integers(0, 72))
        bit1 = int((bit0 + self.rng.integers(1, 72)) % 72)
        what = f"{side.upper()} word 0x{word:x} (bits {bit0}, {bit1})"
        loads = case.descriptors(job)[:len(case.loads)]
        work = case.descriptors(job + 1)[len(case.loads):]
        dbe_before = await self.regs.rd(D.REG_ECC_DBE_COUNT)

        await self.regs.wr(D.REG_INJ_ADDR, word)
        await self.regs.wr(D.REG_INJ_CTRL, 0x1 | 0x4 | bit0 << 8 | bit1 << 16)
        d_load, r_load = self.builder.job(job, loads)
        await self.submit(0, d_load)
        await self.wait_ring(0)
        self.check_record(r_load, job, D.ST_OK)
        inj = await self.regs.rd(D.REG_INJ_CTRL)
        self.sb.expect(inj & 1 == 0, f"{what}: INJ_CTRL.arm still set after the load ({inj:#x})")

        job += 1
        mon = self.start_monitor(watch_words=[word])
        self.env.irq.clear()
        self.model.abort_job(job, D.FLT_SPAD_DBE)
        d_work, r_work = self.builder.job(job, work)
        submitted = self.cycle
        await self.submit(0, d_work)
        _, state = await self.wait_ring(0)
        await self.wait_status_idle()
        await self.wait_quiet()
        mon.stop()
        self.sb.expect(state == D.RING_ST_HALTED, f"{what}: ring 0 state {state}, not halted")
        await self.check_ring_regs((0, ))
        rises = self.env.irq.rises("irq_fault")
        self.sb.expect(len(rises) > 0, f"{what}: irq_fault did not rise")
        abort_cycle = rises[0] if rises else self.cycle
        rec = self.mem.read_bytes(r_work, D.REC_BYTES)
        self.sb.expect(rec == bytes(D.REC_BYTES), f"{what}: a completion record was written")
        await self.check_fault_capture(what, job, client, word)
        dbe_after = await self.regs.rd(D.REG_ECC_DBE_COUNT)
        self.sb.expect(dbe_after > dbe_before, f"{what}: ECC_DBE_COUNT stayed {dbe_after}")
        self.check_swap_timing(mon, what, word)
        self.check_no_output(mon, case, what, submitted, abort_cycle)
        self.check_memory(f"memory after the aborted job {job}")
        await self.restart_ring(0)
        await self.clear_faults()
        self.env.irq.clear()
        return job + 1

    async def check_fault_capture(self, what, job, client, word):
        """First-error capture against the specification's two sources."""
        flt = await self.fault_record()
        self.logger.info(f"{what}: fault record {flt}")
        self.sb.expect(flt["valid"] == 1, f"{what}: no first-error capture")
        self.sb.expect(flt["status"] >> D.FLT_SPAD_DBE & 1,
                       f"{what}: FLT_STATUS {flt['status']:#x} lacks SPAD_DBE")
        if flt["src"] == D.FLT_SPAD_DBE:
            exp_info = client << FLT_INFO_CLIENT_LSB | word
            self.sb.expect(flt["info"] == exp_info,
                           f"{what}: SPAD_DBE info {flt['info']:#x}, expected {exp_info:#x}")
            self.sb.expect(flt["job"] == job,
                           f"{what}: SPAD_DBE job {flt['job']}, expected {job}")
        elif flt["src"] == D.FLT_POISON:
            self.sb.expect(flt["info"] == word << 3,
                           f"{what}: POISON info {flt['info']:#x}, expected {word << 3:#x}")
            self.sb.expect(flt["job"] == job, f"{what}: POISON job {flt['job']}, expected {job}")
        else:
            self.sb.expect(False, f"{what}: first error source {flt['src']} "
                           f"({D.FAULT_NAMES.get(flt['src'], '?')}), expected SPAD_DBE or POISON")
        print(f"ARRAY ECC SWAP: {what}: first error "
              f"{D.FAULT_NAMES.get(flt['src'], flt['src'])} job {flt['job']} info "
              f"{flt['info']:#x}, FLT_STATUS {flt['status']:#x}")

    def check_swap_timing(self, mon, what, word):
        """The poisoned word was fetched while the array took k-steps."""
        reads = [c for c, _, w in mon.word_reads if w == word]
        self.sb.expect(len(reads) > 0, f"{what}: the operand sequencer never read the word")
        if not reads or not mon.commands:
            return
        cmd = mon.commands[0]
        self.sb.expect(cmd.first_k is not None and cmd.first_k <= reads[0] <= cmd.last_k,
                       f"{what}: read in cycle {reads[0]}, k-steps in cycles {cmd.first_k}.."
                       f"{cmd.last_k}: not during a swap")
        self.logger.info(f"{what}: read in cycle {reads[0]}; tile starts {cmd.tile_starts}, "
                         f"k-steps {cmd.first_k}..{cmd.last_k}, completion {cmd.cpl}")
        self.sb.expect(cmd.cpl is None or cmd.status == D.ST_POISON,
                       f"{what}: ARRAY completion status {cmd.status}")
        self._first_read = reads[0]

    def check_no_output(self, mon, case, what, submitted, abort_cycle):
        """Nothing of the result lands after the poisoned read or the abort."""
        limit = abort_cycle + self.ABORT_GRACE
        late = [(c, w) for c, w in mon.vec_writes if c > limit]
        self.sb.expect(not late, f"{what}: {len(late)} vector writes after cycle {limit}, first "
                       f"{late[:2]}")
        cmd = mon.commands[0] if mon.commands else None
        read = getattr(self, "_first_read", None)
        if cmd is not None and read is not None:
            later = [i for i, c in enumerate(cmd.tile_starts) if c > read]
            rows = self.cfg.array_rows
            words = set()
            for tile in later:
                for r in range(tile * rows, min(case.m_rows, (tile + 1) * rows)):
                    base = case.c_spad + r * case.c_stride
                    words.update(range(base >> 3, (base + case.out_width() + 7) >> 3))
            bad = [(c, w) for c, w in mon.vec_writes if w in words]
            self.sb.expect(not bad, f"{what}: rows of poisoned tiles {later} written: {bad[:2]}")
        landed = [b for b in self.mem.wr_log if b["aw_cycle"] > submitted]
        self.sb.expect(not landed, f"{what}: {len(landed)} AXI write bursts after the job was "
                       f"submitted, first {landed[:1]}")
        out = self.mem.read_bytes(case.c_mem, case.m_rows * case.out_width())
        self.sb.expect(out == bytes(len(out)), f"{what}: the result reached memory")

    # ------------------------------------------------------------ clean run
    async def clean_run(self, job):
        p = NhArrayCase.params("matmul", self.rng, self.cfg, **self.shape())
        checked = await self.run_array_cases([NhArrayCase("matmul", self.rng, p)],
                                             first_job=job)
        self.logger.info(f"clean job {job} after the abort, {checked} INT32 results checked")
        return job + 1
