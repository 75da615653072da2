"""Agent of the engine issue ports (Engine issue ports) in the role of the
eight engines: ``cmd_ready`` from flops with per-engine random
back-pressure, commands completed in acceptance order after random delays
with one ``cpl_valid`` pulse each, and the abort handshake: on ``abort_req``
every engine drops its work, completes nothing more and raises ``quiesced``
(a register: high only in cycles whose previous cycle had ``abort_req``
high) after a random delay; it falls when ``abort_req`` falls. A DMA channel
also keeps ``quiesced`` low while the memory agent owes a response on the
command processor port (the DMA's quiesced covers that port). Absent
engines drive ``cmd_ready`` low and ``quiesced`` low (the command processor
takes an absent engine's ``quiesced`` as high)."""

from collections import deque

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from cp_engine_cfg import CpEngineCfg
from model import nh_desc as D

DMA_ENGINES = (0, 1, 2, 3)


class CpEngineAgent(pyuvm.uvm_component):
    """Drives after the rising edge, samples at the falling edge. Reports
    acceptances, completions and quiesce to the scoreboard."""

    def __init__(self, name, parent, dut, params, clocks, sb, mem, rng):
        super().__init__(name, parent)
        self.dut = dut
        self.p = params
        self.clocks = clocks
        self.sb = sb
        self.mem = mem
        self.rng = rng
        n = params.PORTS
        self.cfg = [CpEngineCfg() for _ in range(n)]
        self.work = [deque() for _ in range(n)]  # [uid, tag, due, status]
        self.released = set()
        self.abort = False
        self.abort_cycle = None
        self.quiesce_at = [None] * n
        self.quiesced_cycle = [None] * n
        self.accept_count = [0] * n
        self._ready = 0
        self._cpl = 0
        self._status = 0
        self._quiesced = 0
        dut.cmd_ready.value = 0
        dut.cpl_valid.value = 0
        dut.cpl_status.value = 0
        dut.quiesced.value = 0

    def start(self):
        cocotb.start_soon(self._run())

    def release(self, uid):
        """Let a held command complete."""
        self.released.add(uid)

    def busy(self):
        return any(self.work)

    def _next_outputs(self, cycle, abort_now):
        n = self.p.PORTS
        ready = cpl = status = quiesced = 0
        for e in range(n):
            cfg = self.cfg[e]
            if not self.p.present(e):
                continue
            if not abort_now and self.rng.random() < cfg.ready_prob:
                ready |= 1 << e
            if not abort_now and self.work[e]:
                uid, _, due, st = self.work[e][0]
                if due <= cycle + 1 and (uid not in cfg.hold or uid in self.released):
                    self.work[e].popleft()
                    cpl |= 1 << e
                    status |= (st & 0xFF) << (8 * e)
                    self.sb.engine_completed(e, uid, st, cycle + 1)
            if abort_now and self.quiesce_at[e] is not None and cycle + 1 >= self.quiesce_at[e]:
                if not (e in DMA_ENGINES and self.mem.outstanding()):
                    quiesced |= 1 << e
        self._ready, self._cpl, self._status, self._quiesced = ready, cpl, status, quiesced

    async def _run(self):
        dut = self.dut
        n = self.p.PORTS
        while True:
            await RisingEdge(dut.clk)
            dut.cmd_ready.value = self._ready
            dut.cpl_valid.value = self._cpl
            dut.cpl_status.value = self._status
            dut.quiesced.value = self._quiesced
            await FallingEdge(dut.clk)
            cycle = self.clocks.cycle
            if self.clocks.in_reset:
                for q in self.work:
                    q.clear()
                self._ready = self._cpl = self._status = self._quiesced = 0
                self.abort = False
                continue
            valid = int(dut.cmd_valid.value)
            abort_now = bool(int(dut.abort_req.value))
            if valid and abort_now:
                self.sb.error(f"cmd_valid {valid:#x} while abort_req is high (cycle {cycle})")
            acc = valid & self._ready
            if acc:
                desc_all = int(dut.cmd_desc.value)
                tag_all = int(dut.cmd_tag.value)
            for e in range(n):
                if not (acc >> e) & 1:
                    if (valid >> e) & 1:
                        self.sb.engine_offered(e, cycle)
                    continue
                desc = ((desc_all >> (e * D.DESC_W)) & ((1 << D.DESC_W) - 1)).to_bytes(
                    D.DESC_BYTES, "little")
                tag = (tag_all >> (4 * e)) & 0xF
                uid = self.sb.engine_accepted(e, desc, tag, cycle)
                self.accept_count[e] += 1
                cfg = self.cfg[e]
                delay = int(self.rng.integers(cfg.cpl_delay[0], cfg.cpl_delay[1] + 1))
                due = cycle + delay
                if self.work[e]:
                    due = max(due, self.work[e][-1][2] + 1)
                self.work[e].append([uid, tag, due, cfg.status.get(uid, D.ST_OK)])
            # quiesced is a register; (_quiesced & ~ quiesced_seen) reports
            if self._quiesced:
                for e in range(n):
                    if (self._quiesced >> e) & 1 and self.quiesced_cycle[e] is None:
                        self.quiesced_cycle[e] = cycle
            if abort_now and not self.abort:
                self.abort = True
                self.abort_cycle = cycle
                for e in range(n):
                    dropped = [w[0] for w in self.work[e]]
                    self.work[e].clear()
                    self.sb.engine_dropped(e, dropped, cycle)
                    cfg = self.cfg[e]
                    self.quiesced_cycle[e] = None
                    if cfg.never_quiesce:
                        self.quiesce_at[e] = None
                    else:
                        d = int(self.rng.integers(cfg.quiesce_delay[0], cfg.quiesce_delay[1] + 1))
                        self.quiesce_at[e] = cycle + d
            elif not abort_now and self.abort:
                self.abort = False
                self.quiesce_at = [None] * n
                self.sb.abort_fell(cycle)
            self._next_outputs(cycle, abort_now)
