"""Read-only monitor of the compute path inside nh_npu_top."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from env.nh_sample import uint as _int
from model import nh_desc as D


class NhArrayCommand:
    """What the monitor saw of one ARRAY command.

    ``issue``: cycle ``cmd_valid`` rose at the ARRAY issue port; ``accept``:
    the handshake; ``cpl`` and ``status``: the ``array_cpl_valid`` pulse.
    ``ksteps``: k-steps with valid operands at the edge of row 0; ``first_k``
    and ``last_k``: cycles of the first and last of them; ``tiles``: tile
    starts (first k-step flags) and ``tile_starts`` their cycles; ``gaps``:
    (cycle, length, tile) of every run
    of cycles without a valid k-step between the first and the last k-step,
    ``tile`` being the index of the tile whose k-step ends the run and
    ``at_tile_start`` telling whether that k-step starts the tile;
    ``dma_grants``: scratchpad grants of the DMA lanes in the same window.
    """

    def __init__(self, issue, accept):
        self.issue = issue
        self.accept = accept
        self.cpl = None
        self.status = None
        self.ksteps = 0
        self.first_k = None
        self.last_k = None
        self.tiles = 0
        self.tile_starts = []
        self.gaps = []
        self.no_operand = 0
        self.dma_grants = 0

    @property
    def bubbles(self):
        """k-step cycles without valid operands between the first and the
        last k-step of the command."""
        return sum(g["length"] for g in self.gaps)

    def bubbles_inside_tiles(self):
        return sum(g["length"] for g in self.gaps if not g["at_tile_start"])

    def bubbles_at_tile_starts(self):
        return sum(g["length"] for g in self.gaps if g["at_tile_start"])

    def describe(self):
        return (f"issue {self.issue} accept {self.accept} completion {self.cpl} status "
                f"{self.status}; {self.tiles} tiles, {self.ksteps} k-steps in cycles "
                f"{self.first_k}..{self.last_k}, {self.bubbles} bubble cycles "
                f"({len(self.gaps)} gaps, first {self.gaps[:3]})")


class NhArrayMonitor:
    """Samples, once per core cycle after the rising edge, the edge of the MAC
    array (row 0's k-step, A and B valids and flags), the ARRAY issue port,
    the ARRAY completion, the operand lanes' requests and grants and the
    vector unit's scratchpad writes. It drives nothing.

    Row 0 has no skew and column 0 none either, so in one cycle row 0's
    A valid and column 0's B valid belong to the k-step at row 0's edge.
    ``require_b`` (default) counts a k-step only with column 0's B operand
    valid, which holds for every k-step of MATMUL and CONV; in DWCONV only
    one column has a B operand per k-step, so it is turned off there.

    ``watch_words`` (word addresses): every granted operand read of one of
    them is logged in ``word_reads`` as (cycle, side, word address). Granted
    vector-unit writes are logged in ``vec_writes`` as (cycle, word address).
    """

    def __init__(self, dut, clocks, watch_words=(), require_b=True):
        self.top = dut.u_top
        self.clk = dut.clk
        self.clocks = clocks
        self.require_b = require_b
        self.watch_words = set(int(w) for w in watch_words)
        self.commands = []
        self.word_reads = []
        self.vec_write_cycles = []
        # (cycle, word address) of every granted vector-unit write.
        self.vec_writes = []
        self.opa_lost = 0
        self.opb_lost = 0
        # Cycles in which an operand lane's request was not granted.
        self.lost_cycles = []
        self.cycles = 0
        self._task = None
        self._pending = []
        self._open = None
        self._gap = 0
        self._gap_start = None
        self._cpl_next = 0
        self._dma_since_k = 0
        self._valid_prev = 0
        self._waddr_w = None

    def start(self):
        top = self.top
        self._sig = {name: getattr(top, name) for name in (
            "arr_k_valid", "arr_a_valid", "arr_b_valid", "arr_k_first", "eng_cmd_valid",
            "eng_cmd_ready", "array_cpl_valid", "array_cpl_status", "opa_req_valid",
            "opa_req_ready", "opa_req_write", "opa_req_addr", "opb_req_valid", "opb_req_ready",
            "opb_req_write", "opb_req_addr", "vec_req_valid", "vec_req_ready",
            "vec_req_write", "vec_req_addr", "dma_req_valid",
            "dma_req_ready")}  # yapf: disable
        lanes = len(self._sig["opa_req_valid"])
        self._waddr_w = len(self._sig["opa_req_addr"]) // lanes
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    # ------------------------------------------------------------ sampling
    async def _run(self):
        s = self._sig
        eng = 1 << D.ENG_ARRAY
        edge = RisingEdge(self.clk)
        read_only = ReadOnly()
        cmd_valid = s["eng_cmd_valid"]
        cmd_ready = s["eng_cmd_ready"]
        cpl_valid = s["array_cpl_valid"]
        while True:
            await edge
            await read_only
            cycle = self.clocks.cycle
            self.cycles += 1
            valid = _int(cmd_valid) & eng
            if valid and not self._valid_prev:
                self._issue_cycle = cycle
            if valid and _int(cmd_ready) & eng:
                cmd = NhArrayCommand(self._issue_cycle, cycle)
                self.commands.append(cmd)
                self._pending.append(cmd)
            self._valid_prev = valid
            self._edge(cycle)
            if _int(cpl_valid):
                if self._cpl_next < len(self.commands):
                    cmd = self.commands[self._cpl_next]
                    cmd.cpl = cycle
                    cmd.status = _int(s["array_cpl_status"])
                self._cpl_next += 1
            self._lanes(cycle)

    def _edge(self, cycle):
        s = self._sig
        k_valid = _int(s["arr_k_valid"]) & 1
        operand = k_valid and _int(s["arr_a_valid"]) & 1
        if self.require_b:
            operand = operand and _int(s["arr_b_valid"]) & 1
        first = k_valid and _int(s["arr_k_first"]) & 1
        if first and self._pending:
            # The first tile start after an acceptance opens that command;
            # k-steps of the previous one still in the pipeline stay with it.
            self._open = self._pending.pop(0)
            self._gap = 0
            self._dma_since_k = 0
        cmd = self._open
        if cmd is None:
            return
        if k_valid and not operand:
            cmd.no_operand += 1
        if operand:
            if first:
                cmd.tiles += 1
                cmd.tile_starts.append(cycle)
            if cmd.first_k is None:
                cmd.first_k = cycle
            elif self._gap:
                cmd.gaps.append({"cycle": self._gap_start, "length": self._gap,
                                 "tile": cmd.tiles - 1, "at_tile_start": bool(first)})
            self._gap = 0
            cmd.dma_grants += self._dma_since_k
            self._dma_since_k = 0
            cmd.ksteps += 1
            cmd.last_k = cycle
        elif cmd.first_k is not None:
            if self._gap == 0:
                self._gap_start = cycle
            self._gap += 1

    def _lanes(self, cycle):
        # A ready, write or address vector is read only when a request
        # valid makes it matter: the values recorded are those of reading
        # every vector in every cycle.
        s = self._sig
        for side in ("opa", "opb"):
            valid = _int(s[side + "_req_valid"])
            if not valid:
                continue
            ready = _int(s[side + "_req_ready"])
            if valid & ~ready:
                self.lost_cycles.append((cycle, side))
                if side == "opa":
                    self.opa_lost += 1
                else:
                    self.opb_lost += 1
            granted = valid & ready
            if granted:
                granted &= ~_int(s[side + "_req_write"])
            if granted and self.watch_words:
                addrs = _int(s[side + "_req_addr"])
                mask = (1 << self._waddr_w) - 1
                lane = 0
                while granted >> lane:
                    if granted >> lane & 1:
                        word = addrs >> (lane * self._waddr_w) & mask
                        if word in self.watch_words:
                            self.word_reads.append((cycle, side, word))
                    lane += 1
        dma = _int(s["dma_req_valid"])
        if dma:
            dma &= _int(s["dma_req_ready"])
            self._dma_since_k += bin(dma).count("1")
        vec = _int(s["vec_req_valid"])
        if vec:
            vec &= _int(s["vec_req_ready"])
        if vec:
            vec &= _int(s["vec_req_write"])
        if vec:
            self.vec_write_cycles.append(cycle)
            addrs = _int(s["vec_req_addr"])
            mask = (1 << self._waddr_w) - 1
            lane = 0
            while vec >> lane:
                if vec >> lane & 1:
                    self.vec_writes.append((cycle, addrs >> (lane * self._waddr_w) & mask))
                lane += 1

    # ------------------------------------------------------------ results
    def lost_near(self, cycle, before=16):
        """Operand grants lost in the ``before`` cycles up to ``cycle``."""
        return [c for c in self.lost_cycles if cycle - before <= c[0] <= cycle]

    def vec_writes_near(self, cycle, before=16):
        return [c for c in self.vec_write_cycles if cycle - before <= c <= cycle]

    def kstep_active(self, cycle):
        """True when ``cycle`` lies between the first and last k-step of an
        observed command."""
        for cmd in self.commands:
            if cmd.first_k is not None and cmd.first_k <= cycle <= cmd.last_k:
                return True
        return False
