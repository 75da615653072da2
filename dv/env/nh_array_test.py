"""Base class of the compute-path tests: array monitor and tile arithmetic."""

from env.nh_array_case import NhArrayCase
from env.nh_array_monitor import NhArrayMonitor
from env.nh_base_test import NhBaseTest
from model import nh_desc as D


def _ceil_div(a, b):
    return -(-int(a) // int(b))


def _round_up(value, align):
    return _ceil_div(value, align) * align


class NhArrayTest(NhBaseTest):
    """NhBaseTest with the compute-path monitor and the tile and k-step
    counts that the operand sequencer's specification gives for a command
    (output tiles of ARRAY_ROWS rows by ARRAY_COLS channels, by 2*ARRAY_COLS
    channels with INT4 weights; MATMUL K k-steps per tile, CONV KH*KW*C,
    DWCONV KH*KW per channel of the tile)."""

    def start_monitor(self, **kwargs):
        self.monitor = NhArrayMonitor(self.dut, self.env.clocks, **kwargs).start()
        return self.monitor

    def tile_cols(self, case):
        """Output channels of one tile: an INT4 tile holds two channels per
        PE column (array page, "INT4 weights at double rate")."""
        return self.cfg.array_cols * (2 if case.int4 else 1)

    def expected_tiles(self, case):
        rows = _ceil_div(case.m_rows, self.cfg.array_rows)
        return rows * _ceil_div(case.p["n"], self.tile_cols(case))

    def expected_ksteps(self, case):
        """k-steps of the command at row 0's edge."""
        p = case.p
        row_tiles = _ceil_div(case.m_rows, self.cfg.array_rows)
        if case.kind == "matmul":
            return self.expected_tiles(case) * p["k"]
        if case.kind == "conv":
            return self.expected_tiles(case) * p["kh"] * p["kw"] * p["c"]
        return row_tiles * p["kh"] * p["kw"] * p["n"]

    def check_command_shape(self, cmd, case, what):
        """Tile starts and k-steps seen at the array edge against the counts
        of the specification, and a completion with status OK."""
        self.sb.expect(cmd.tiles == self.expected_tiles(case),
                       f"{what}: {cmd.tiles} tiles entered the array, expected "
                       f"{self.expected_tiles(case)}")
        self.sb.expect(cmd.ksteps == self.expected_ksteps(case),
                       f"{what}: {cmd.ksteps} k-steps at row 0, expected "
                       f"{self.expected_ksteps(case)}")
        self.sb.expect(cmd.no_operand == 0,
                       f"{what}: {cmd.no_operand} k-steps at row 0 without valid operands")
        self.sb.expect(cmd.cpl is not None and cmd.status == 0,
                       f"{what}: completion cycle {cmd.cpl} status {cmd.status}")

    # ------------------------------------------------------------ banks
    def spad_bank(self, word):
        """Bank of a word address (scratchpad specification, address
        mapping: the low bank bits XOR the next ones)."""
        bits = self.cfg.spad_banks.bit_length() - 1
        mask = (1 << bits) - 1
        return (word & mask) ^ (word >> bits & mask)

    def matmul_slot_conflicts(self, p, a0, b0):
        """Bank conflicts between the A and B reads of a MATMUL in the slot
        order of the operand sequencer's specification, with A at byte
        address ``a0`` and B at ``b0`` and the row strides NhArrayCase uses.
        Both sides K-contiguous: in slot s the A lanes read lines
        ``l + LANES*s`` and the B lanes lines ``l + LANES*s'`` of the same
        group, s' = {s[2], ~s[0], s[1]} with eight slots per group (the
        formula names three slot bits; with fewer slots s' = s); both K-major: in slot i lane l of
        each side reads word l of k-step i. The sides are paced (one slot on
        both in the same cycle). Returns (slots with a conflict, slots)."""
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        lanes_a, lanes_b = max(1, rows // 8), max(1, cols // 8)
        m, n, k = p["m"], p["n"], p["k"]
        bad = total = 0
        for n0 in range(0, n, cols):
            for m0 in range(0, m, rows):
                for k0 in range(0, k, 8):
                    for slot_words in self._slots(p, a0, b0, m0, n0, k0, lanes_a, lanes_b):
                        banks = [self.spad_bank(w) for w in slot_words]
                        total += 1
                        bad += int(len(banks) != len(set(banks)))
        return bad, total

    def _slots(self, p, a0, b0, m0, n0, k0, lanes_a, lanes_b):
        rows, cols = self.cfg.array_rows, self.cfg.array_cols
        m, n, k = p["m"], p["n"], p["k"]
        if not p["a_kmajor"] and not p["b_kmajor"]:
            a_stride, b_stride = _round_up(k, 8), _round_up(k, 8)
            slots_b = cols // lanes_b
            for s in range(rows // lanes_a):
                words = [(a0 + (m0 + l + lanes_a * s) * a_stride + k0) >> 3
                         for l in range(lanes_a) if m0 + l + lanes_a * s < m]
                if s < slots_b:
                    sp = s
                    if slots_b == 8:
                        sp = (s >> 2 & 1) << 2 | (~s & 1) << 1 | (s >> 1 & 1)
                    words += [(b0 + (n0 + l + lanes_b * sp) * b_stride + k0) >> 3
                              for l in range(lanes_b) if n0 + l + lanes_b * sp < n]
                yield words
        elif p["a_kmajor"] and p["b_kmajor"]:
            a_stride, b_stride = _round_up(m, 8), _round_up(n, 8)
            for i in range(min(8, k - k0)):
                words = [((a0 + m0 + (k0 + i) * a_stride) >> 3) + l for l in range(lanes_a)]
                words += [((b0 + n0 + (k0 + i) * b_stride) >> 3) + l for l in range(lanes_b)]
                yield words
        else:
            raise ValueError("the sides of a mixed-layout MATMUL are not paced")

    def conflict_free_b_skew(self, p):
        """The smallest skew of B (bytes, a multiple of 8 below 8*banks*banks)
        from its 64-byte aligned address, with A at scratchpad address 0 as
        NhArrayCase places it, that gives no A/B bank conflict in any slot;
        (skew, conflicts, slots)."""
        a_bytes = p["k"] * _round_up(p["m"], 8) if p["a_kmajor"] else p["m"] * _round_up(
            p["k"], 8)
        best = None
        for skew in range(0, 8 * self.cfg.spad_banks**2, 8):
            bad, total = self.matmul_slot_conflicts(p, 0, _round_up(a_bytes, 64) + skew)
            if best is None or bad < best[1]:
                best = (skew, bad, total)
            if bad == 0:
                break
        return best

    # ------------------------------------------------------------ bubbles
    async def run_no_bubble(self, specs):
        """Run each (name, kind, fields) as its own job with the monitor on
        and require, per command, the specified tile and k-step counts and no
        cycle without a valid k-step between its first and last k-step. Each
        MATMUL's B is placed without A/B bank conflicts. Results are checked
        against the model and onnxruntime. Returns the monitor."""
        cases = []
        for name, kind, fields in specs:
            p = NhArrayCase.params(kind, self.rng, self.cfg, **fields)
            case = NhArrayCase(kind, self.rng, p)
            if kind == "matmul":
                skew, bad, slots = self.conflict_free_b_skew(p)
                case.skew = {"b": skew}
                self.logger.info(f"{name}: B skewed by {skew} bytes, {bad} of {slots} "
                                 "slots with an A/B bank conflict")
                self.sb.expect(bad == 0, f"{name}: no placement without bank conflicts")
            cases.append(case)
        mon = self.start_monitor()
        checked = await self.run_array_cases(cases)
        mon.stop()
        self.sb.expect(len(mon.commands) == len(cases),
                       f"{len(mon.commands)} ARRAY commands seen, {len(cases)} issued")
        for (name, _, _), case, cmd in zip(specs, cases, mon.commands):
            what = f"{name} ({case.describe()})"
            self.check_command_shape(cmd, case, what)
            print(f"ARRAY NO-BUBBLE: {self.cfg.name} {name}: {cmd.tiles} tiles, "
                  f"{cmd.ksteps} k-steps, {cmd.bubbles} empty k-step cycles "
                  f"({cmd.bubbles_at_tile_starts()} before tile starts, "
                  f"{cmd.bubbles_inside_tiles()} inside tiles)")
            self.logger.info(f"{name}: {cmd.describe()}")
            span = (cmd.last_k or 0) - (cmd.first_k or 0)
            lost = len(mon.lost_near(cmd.last_k or 0, span))
            self.logger.info(f"{name}: operand grants lost in the run: {lost}")
            for gap in cmd.gaps[:4]:
                self.logger.info(
                    f"  gap at {gap['cycle']} ({gap['length']} cycles): operand grants lost "
                    f"{mon.lost_near(gap['cycle'])}, vector writes "
                    f"{mon.vec_writes_near(gap['cycle'])}")
            self.sb.expect(cmd.bubbles == 0,
                           f"{what}: {cmd.bubbles} cycles without a valid k-step between the "
                           f"first and last k-step; gaps {cmd.gaps[:4]}")
        self.logger.info(f"{len(cases)} commands, {checked} INT32 results checked")
        return mon

    # ------------------------------------------------------------ matmul targets
    async def run_matmul_target(self, fields, target, ideal, tag, what):
        """The matmul target measure (architecture, "How the targets are
        measured"): a first job loads the operands of a 256x256x256 MATMUL
        (A [M][K], B [N][K], ``fields`` added to the case's choices) and the
        parameter records; the second job holds only the MATMUL, with
        per-channel requantized INT8 output to the scratchpad; a read-only
        monitor of the ARRAY issue port gives the cycles from the command's
        issue to its completion, which must be at most ``target``, and the
        ARRAY busy-cycle counter must meet it too; a third job writes C
        back, checked against the model and onnxruntime. Prints
        "``tag``: ``what`` issue to completion ... cycles"."""
        p = NhArrayCase.random_params("matmul", self.rng, self.cfg)
        p.update(m=256, n=256, k=256, a_kmajor=False, b_kmajor=False, out_fmt="int8",
                 clip=None, bias=True, **fields)
        case = NhArrayCase("matmul", self.rng, p)
        case.place(self.builder, 0, self.cfg.spad_bytes)
        loads = case.descriptors(1)[:len(case.loads)]
        d1, r1 = self.builder.job(1, loads)
        d2, r2 = self.builder.job(2, [case.array_descriptor(2)])
        d3, r3 = self.builder.job(3, [case.descriptors(3)[-1]])
        await self.submit(0, d1)
        await self.wait_ring(0)
        await self.regs.wr(D.REG_PERF_CTRL, 0x1)
        mon = self.start_monitor()
        await self.submit(0, d2)
        await self.wait_ring(0)
        mon.stop()
        busy = await self.regs.rd(D.REG_PERF_BUSY0 + 4 * D.ENG_ARRAY)
        self.sb.expect(len(mon.commands) == 1, f"{len(mon.commands)} ARRAY commands seen")
        cmd = mon.commands[0] if mon.commands else None
        cycles = None
        if cmd is not None and cmd.cpl is not None:
            cycles = cmd.cpl - cmd.issue
            self.check_command_shape(cmd, case, what)
        await self.submit(0, d3)
        await self.wait_ring(0)
        await self.wait_quiet()
        rec = self.mem.read_bytes(r2, D.REC_BYTES)
        rec_cycles = int.from_bytes(rec[8:16], "little")
        bubbles = cmd.bubbles if cmd is not None else None
        print(f"{tag}: {what} issue to completion {cycles} cycles (target {target}, ideal "
              f"{ideal}); PERF_BUSY {busy} cycles; job record {rec_cycles} cycles; {bubbles} "
              "empty k-step cycles")
        self.logger.info(f"{what}: {cycles} cycles, busy {busy}, record {rec_cycles} cycles; "
                         f"{cmd.describe() if cmd else ''}")
        self.sb.expect(cycles is not None, "the MATMUL's issue and completion were not seen")
        self.sb.expect(cycles is not None and cycles <= target,
                       f"{what} took {cycles} cycles, target {target}")
        self.sb.expect(busy > 0, "ARRAY busy-cycle counter did not count")
        self.sb.expect(busy <= target, f"PERF_BUSY {busy} cycles, target {target}")
        self.sb.expect(rec_cycles >= busy, f"record cycle count {rec_cycles} below busy {busy}")
        for rec_addr, job in ((r1, 1), (r2, 2), (r3, 3)):
            self.check_record(rec_addr, job, D.ST_OK)
        self.check_memory()
        self.check_case_onnx(3, case)
