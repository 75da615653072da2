"""Scoreboard of the command processor unit testbench.

It follows every descriptor placed in a ring (CpCmd) and checks, from the
specification (command processor unit page; Descriptors, jobs and numerics;
Engine issue ports; Command processor memory port):

* on the engine ports: each descriptor reaches the engine of its issue
  class, whole and once, in ring order per engine; no command of one job
  overlaps a command of another job; a command with the FENCE flag or
  behind a FENCE descriptor is offered only after every older command of
  its job completed; a waiting command is offered only when more signals of
  its semaphore (of its job) completed than older waits took; a VEC waits for
  every older FTAB_LOAD; nothing is offered to an absent engine or while
  ``abort_req`` is high; no command of an aborted job after the abort;
* on the memory port: every read burst starts at the ring's fetch index,
  holds 1 to 4 descriptors, ends at the ring end and inside a 4 KiB page,
  asks for no more than is pending and, where the queue has room, for as
  many as the rules allow; a burst ending with a JOB_END commits up to it;
* completion records: address and strobes of the record write, job id,
  status and the cycle count (bounded by the observed issue of the job's
  first and last commands), written only after every older command of the
  job completed, the JOB_END retired and ``cp_irq_done`` pulsed only after
  its B response;
* at the end, against the reference model (NpuModel) run on the same rings:
  the completion records (order, job, status), the command processor's
  fault events (source, job, info where the model specifies it), ring
  consumer indices and ring states.
"""

from collections import deque

import pyuvm

from cp_cmd import ENG_CTRL, CpCmd
from model import nh_desc as D

ENG_NAMES = ("DMA0", "DMA1", "DMA2", "DMA3", "ARRAY", "VECTOR", "SELECT", "ATTN", "CTRL")
CP_SOURCES = (D.FLT_CMDQ_PARITY, D.FLT_DESC, D.FLT_FETCH, D.FLT_CPL_WRITE, D.FLT_DEADLINE,
              D.FLT_QUIESCE, D.FLT_SW_ABORT)


class CpScoreboard(pyuvm.uvm_component):

    def __init__(self, name, parent, params, clocks):
        super().__init__(name, parent)
        self.p = params
        self.clocks = clocks
        self.errors = []
        self.cmds = []  # every pushed descriptor, in push order
        self.by_uid = {}
        self.pending = {}  # (ring, eng) -> deque of CpCmd not yet accepted
        self.outstanding = [deque() for _ in range(params.PORTS)]
        self.offer_since = [None] * params.PORTS
        self.jobs = []  # dicts: ring, job, cmds, je
        self.ooo_pairs = 0
        self.abort_cycles = []
        self.abort_fall_cycles = []
        self.irq_cycles = []
        self.allow_refetch = False
        self.strict_fetch = True
        self.refetches = 0
        self.rec_checked = 0

    def error(self, msg):
        if len(self.errors) < 60:
            self.logger.error(msg)
        self.errors.append(msg)

    def expect(self, cond, msg):
        if not cond:
            self.error(msg)

    # ------------------------------------------------------------ program
    def add(self, uid, ring, index, addr, desc, job):
        cmd = CpCmd.make(uid, ring, index, addr, desc, job, self.p.eng_present)
        cmd.seq = len(self.cmds)
        self.cmds.append(cmd)
        self.by_uid[uid] = cmd
        open_job = None
        for j in reversed(self.jobs):
            if j["ring"] == ring:
                if j["je"] is None:
                    open_job = j
                break
        # Job check at the issue stage: JOB_BEGIN only outside a job, every
        # other descriptor only inside one and with the running job's id.
        if open_job is not None and (cmd.op == D.OP_JOB_BEGIN or cmd.job != open_job["job"]):
            cmd.st, cmd.eng = D.ST_DESC_ERR, ENG_CTRL
        if open_job is None and cmd.op != D.OP_JOB_BEGIN:
            cmd.st, cmd.eng = D.ST_DESC_ERR, ENG_CTRL
        if cmd.on_engine:
            self.pending.setdefault((ring, cmd.eng), deque()).append(cmd)
        if cmd.op == D.OP_JOB_BEGIN and cmd.st == D.ST_OK:
            entry = dict(ring=ring, job=job, cmds=[cmd], je=None)
            self.jobs.append(entry)
            cmd.extra["job"] = entry
        elif open_job is not None:
            open_job["cmds"].append(cmd)
            cmd.extra["job"] = open_job
            if cmd.op == D.OP_JOB_END:
                open_job["je"] = cmd
        return cmd

    def job_of(self, cmd):
        return cmd.extra.get("job")

    # ------------------------------------------------------------ engine side
    def engine_offered(self, eng, cycle):
        if self.offer_since[eng] is None:
            self.offer_since[eng] = cycle

    def engine_accepted(self, eng, desc, tag, cycle):
        offered = self.offer_since[eng] if self.offer_since[eng] is not None else cycle
        self.offer_since[eng] = None
        if not self.p.present(eng):
            self.error(f"{ENG_NAMES[eng]} (absent) accepted a command in cycle {cycle}")
        cmd = None
        for ring in (0, 1):
            q = self.pending.get((ring, eng))
            if q and q[0].desc == desc:
                cmd = q.popleft()
                break
        if cmd is None:
            known = [c for c in self.cmds if c.desc == desc]
            what = known[0].name if known else "an unknown descriptor"
            if known and known[0].accepted is not None:
                what += " a second time"
            elif known:
                heads = [q[0].name for (r, e), q in self.pending.items() if e == eng and q]
                what += f" out of ring order (next expected: {heads})"
            self.error(f"{ENG_NAMES[eng]} got {what} in cycle {cycle}")
            return None
        cmd.offered, cmd.accepted = offered, cycle
        cmd.extra["tag"] = tag
        if cmd.aborted:
            self.error(f"{cmd.name} of an aborted job offered in cycle {offered}")
        self._check_order(cmd)
        self.outstanding[eng].append(cmd)
        return cmd.uid

    def engine_completed(self, eng, uid, status, cycle):
        if not self.outstanding[eng] or self.outstanding[eng][0].uid != uid:
            self.error(f"{ENG_NAMES[eng]}: completion of uid {uid} not at the head")
            return
        cmd = self.outstanding[eng].popleft()
        cmd.completed, cmd.status = cycle, status

    def engine_dropped(self, eng, uids, cycle):
        for cmd in self.outstanding[eng]:
            cmd.dropped = True
        self.outstanding[eng].clear()
        if not self.abort_cycles or self.abort_cycles[-1] != cycle:
            self.abort_cycles.append(cycle)

    def abort_fell(self, cycle):
        self.abort_fall_cycles.append(cycle)

    def mark_aborted(self, job_entry, after_cycle):
        """The job was aborted at ``after_cycle``: commands not yet accepted
        must never be offered, and leave the per-engine queues."""
        for cmd in job_entry["cmds"]:
            cmd.aborted = True
            if cmd.on_engine and cmd.accepted is None:
                q = self.pending.get((cmd.ring, cmd.eng))
                if q and cmd in q:
                    q.remove(cmd)
        job_entry["aborted"] = after_cycle

    def _check_order(self, x):
        v = x.offered
        # No overlap with another job's commands.
        for y in self.cmds:
            if y is x or not y.on_engine or y.accepted is None or y.dropped:
                continue
            if self.job_of(y) is not self.job_of(x):
                if y.completed is None or y.completed >= v:
                    self.error(f"{x.name} (job {x.job:#x}) offered in cycle {v} while {y.name} "
                               f"(job {y.job:#x}) has not completed")
        job = self.job_of(x)
        if job is None:
            return
        older = [c for c in job["cmds"] if c.seq < x.seq]
        fence_seen = x.fence
        for y in reversed(older):
            if y.op == D.OP_FENCE and y.st == D.ST_OK:
                fence_seen = True
            if not y.on_engine:
                continue
            need = fence_seen
            if x.op == D.OP_VEC and y.op == D.OP_FTAB_LOAD:
                need = True
            if x.kl is not None and y.kl is not None and x.kl == y.kl:
                # A keep-list writer (SELECT) orders against every older
                # user of its slot, a reader against older writers.
                if y.op == D.OP_SELECT or x.op == D.OP_SELECT:
                    need = True
            if x.op in (D.OP_SELECT, D.OP_IMP_CLEAR) and y.op == D.OP_ATTN:
                need = True
            if need and (y.completed is None or y.completed >= v):
                self.error(f"{x.name} offered in cycle {v} before {y.name} completed "
                           f"({y.completed}) (fence or hazard)")
            if y.eng != x.eng and y.accepted is None and not y.dropped:
                self.ooo_pairs += 1
            elif y.eng != x.eng and y.accepted is not None and y.accepted > x.accepted:
                self.ooo_pairs += 1
        if x.wait is not None:
            s = x.wait
            signals = sum(1 for c in job["cmds"] if c.signal == s and (
                (c.on_engine and c.completed is not None and c.completed < v)
                or not c.on_engine))
            waits = sum(1 for c in job["cmds"] if c.wait == s and c.on_engine
                        and c.accepted is not None)
            if waits > signals:
                self.error(f"{x.name} waits on semaphore {s}: offered in cycle {v} as wait "
                           f"{waits} with only {signals} signals completed in its job")

    # ------------------------------------------------------------ retirement
    def retired(self, ring, index, cycle):
        cmd = None
        for c in self.cmds:
            if c.ring == ring and c.index == index and c.retired is None and not c.aborted:
                cmd = c
                break
        if cmd is None:
            return
        cmd.retired = cycle
        if cmd.on_engine and not cmd.dropped and (cmd.completed is None or cmd.completed >= cycle):
            self.error(f"{cmd.name} retired in cycle {cycle} before its completion "
                       f"({cmd.completed})")

    def cons_jump(self, ring, old, new, cycle):
        self.logger.info(f"ring {ring}: RING_CONS {old} -> {new} in cycle {cycle} (flush)")

    def irq_done(self, cycle):
        self.irq_cycles.append(cycle)

    # ------------------------------------------------------------ memory port
    def check_fetch(self, reads, regs):
        """Every read burst of the memory port against the ring rules."""
        size = regs.size
        base = regs.base
        fetch = [0, 0]
        committed = 0
        per_desc = max(1, D.DESC_BYTES // self.p.beat)
        for rec in reads:
            ring = None
            for r in (0, 1):
                if base[r] <= rec["addr"] < base[r] + D.DESC_BYTES * size[r]:
                    ring = r
            if ring is None:
                self.error(f"read burst at {rec['addr']:#x} outside both rings")
                continue
            off = rec["addr"] - base[ring]
            index = off // D.DESC_BYTES
            beats = rec["beats"]
            n = beats // per_desc if self.p.beat < D.DESC_BYTES else beats
            where = f"read burst ring {ring} index {index} ({n} desc, cycle {rec['valid']})"
            if off % D.DESC_BYTES or beats % per_desc:
                self.error(f"{where}: not whole descriptors (addr {rec['addr']:#x}, {beats} beats)")
                continue
            self.expect(1 <= n <= 4, f"{where}: {n} descriptors (1 to 4)")
            self.expect(index + n <= size[ring], f"{where}: passes the ring end {size[ring]}")
            page_left = (4096 - rec["addr"] % 4096) // D.DESC_BYTES
            self.expect(n <= page_left, f"{where}: crosses a 4 KiB boundary")
            prod_late = regs.prod_at(ring, rec["acc"])
            pending_late = (prod_late - index) % size[ring]
            self.expect(n <= pending_late, f"{where}: {pending_late} pending at the request")
            if index != fetch[ring]:
                cons_then = self._cons_at(regs, ring, rec["valid"])
                if self.allow_refetch and index == cons_then:
                    self.refetches += 1
                    fetch[ring] = index
                else:
                    self.error(f"{where}: expected the fetch index {fetch[ring]} "
                               f"(consumer index then {cons_then})")
                    fetch[ring] = index
            if self.strict_fetch and not self.allow_refetch:
                prod_early = regs.prod_at(ring, rec["valid"] - 8)
                pending_early = (prod_early - index) % size[ring]
                retired = sum(1 for c in self.cmds if c.retired is not None
                              and c.retired < rec["valid"] - 8)
                room = self.p.QUEUE_DEPTH - (committed - retired)
                full = min(4, pending_early, size[ring] - index, page_left)
                if n < full and n < room - 1:
                    self.error(f"{where}: {n} descriptors where {full} were pending, within the "
                               f"ring and the page, with about {room} queue entries free")
            if rec.get("dropped") or rec["last_cycle"] is None:
                continue
            if any(r != D.RESP_OKAY for r in rec["resp"]):
                continue
            raw = b"".join(b.to_bytes(self.p.beat, "little") for b in rec["data"])
            written = n
            for k in range(n):
                if raw[64 * k] == D.OP_JOB_END:
                    written = k + 1
                    break
            committed += written
            fetch[ring] = (index + written) % size[ring]

    def _cons_at(self, regs, ring, cycle):
        value = 0
        for c, v in regs.cons_log[ring]:
            if c <= cycle:
                value = v
        return value

    def record_bytes(self, wr):
        """The 16 record bytes of a record write, and the record address,
        after checking length and strobes."""
        beat = self.p.beat
        data = wr["data"].to_bytes(2 * beat, "little")
        strb = wr["strb"]
        if beat == 8:
            self.expect(wr["beats"] == 2, f"record write at {wr['addr']:#x}: {wr['beats']} beats")
            self.expect(strb & 0xFFFF == 0xFFFF, f"record write strobes {strb:#x}")
            return wr["addr"], data[:16]
        self.expect(wr["beats"] == 1, f"record write at {wr['addr']:#x}: {wr['beats']} beats")
        lanes = [lane for lane in range(beat // 16) if (strb >> (16 * lane)) & 0xFFFF]
        if len(lanes) != 1 or (strb >> (16 * lanes[0])) & 0xFFFF != 0xFFFF or \
                strb & ~(0xFFFF << (16 * lanes[0])):
            self.error(f"record write at {wr['addr']:#x}: strobes {strb:#x} are not one "
                       "16-byte lane")
            return wr["addr"], data[:16]
        lane = lanes[0]
        return wr["addr"] + 16 * lane, data[16 * lane:16 * lane + 16]

    def check_records(self, writes, regs, reads, expected):
        """``expected``: list of (job id, status, record address, irq) in
        order (from the model)."""
        got = []
        for wr in writes:
            addr, rec = self.record_bytes(wr)
            job_id = int.from_bytes(rec[0:4], "little")
            status = int.from_bytes(rec[4:8], "little")
            count = int.from_bytes(rec[8:16], "little")
            if wr["resp"] == D.RESP_OKAY:
                got.append((job_id, status, addr))
            je = None
            for j in self.jobs:
                je_cmd = j["je"]
                if je_cmd is None or j.get("rec_write") is not None:
                    continue
                w = D.words_of(je_cmd.desc)
                if (w[D.JE_REC_LO_WORD] | (w[D.JE_REC_HI_WORD] << 32)) == addr:
                    je = j
                    break
            if je is None:
                self.error(f"record write at {addr:#x} (cycle {wr['acc']}) names no JOB_END")
                continue
            je["rec_write"] = wr
            self._check_record_timing(je, wr, count, regs, reads)
        exp = [(j, s, a) for j, s, a, _ in expected]
        if got != exp:
            self.error(f"completion records {[(hex(a), hex(b), hex(c)) for a, b, c in got]}, "
                       f"model {[(hex(a), hex(b), hex(c)) for a, b, c in exp]}")
        self.rec_checked = len(got)
        # One pulse per JOB_END with IRQ_EN that retired: every job that was
        # not aborted, whether its record write succeeded or failed at log
        # severity.
        n_irq = sum(1 for j in self.jobs if j["je"] is not None and j.get("aborted") is None
                    and D.get_field(D.words_of(j["je"].desc), 0, D.HDR_IRQ_EN)
                    and j["je"].retired is not None)
        n_irq_exp = sum(1 for j in self.jobs if j["je"] is not None and j.get("aborted") is None
                        and D.get_field(D.words_of(j["je"].desc), 0, D.HDR_IRQ_EN))
        self.expect(len(self.irq_cycles) == n_irq == n_irq_exp,
                    f"{len(self.irq_cycles)} cp_irq_done pulses, {n_irq} of {n_irq_exp} JOB_ENDs "
                    "with IRQ_EN retired")

    def _check_record_timing(self, job, wr, count, regs, reads):
        je = job["je"]
        name = f"job {job['job']:#x} (ring {job['ring']})"
        eng_cmds = [c for c in job["cmds"] if c.on_engine and c.accepted is not None]
        last_cpl = max((c.completed for c in eng_cmds if c.completed is not None), default=None)
        if last_cpl is not None:
            self.expect(wr["valid"] > last_cpl,
                        f"{name}: record write requested in cycle {wr['valid']}, before the "
                        f"last completion of the job in cycle {last_cpl}")
        if any(c.completed is None for c in eng_cmds):
            self.error(f"{name}: record written with commands of the job not completed")
        # Cycle count: JOB_BEGIN issue to JOB_END issue.
        jb = job["cmds"][0]
        jb_fetch = None
        for rec in reads:
            ring_base = regs.base[job["ring"]]
            lo = ring_base + D.DESC_BYTES * jb.index
            # The slot is reused once JOB_BEGIN retired: the burst that
            # delivered it is the last one over the slot before that.
            limit = jb.retired if jb.retired is not None else wr["valid"]
            if rec["addr"] <= lo < rec["addr"] + rec["beats"] * self.p.beat and rec["last_cycle"]:
                if rec["last_cycle"] < limit:
                    jb_fetch = rec["last_cycle"]
        hi = wr["valid"] - (jb_fetch if jb_fetch is not None else 0)
        lo = 0
        if eng_cmds and last_cpl is not None:
            first_offer = min(c.offered for c in eng_cmds)
            lo = last_cpl - first_offer
        self.expect(lo <= count <= hi, f"{name}: record cycle count {count} outside [{lo}, {hi}] "
                    "(first command offered to last completion; JOB_BEGIN fetched to the "
                    "record request)")
        if wr["b_cycle"] is None:
            self.error(f"{name}: no B response for the record write")
            return
        if je.retired is not None:
            self.expect(je.retired > wr["b_cycle"],
                        f"{name}: JOB_END retired in cycle {je.retired}, B response in "
                        f"{wr['b_cycle']}")
        irq = D.get_field(D.words_of(je.desc), 0, D.HDR_IRQ_EN)
        if irq:
            near = [c for c in self.irq_cycles if c > wr["b_cycle"]]
            self.expect(bool(near), f"{name}: no cp_irq_done after the record's B response")

    # ------------------------------------------------------------ model
    def check_model(self, model, faults, regs):
        exp_ev = [e for e in model.faults.events if e.src in CP_SOURCES]
        got_ev = [e for e in faults.events]
        g = [(s, j) for _, s, j, _ in got_ev]
        x = [(e.src, e.job) for e in exp_ev]
        if g != x:
            self.error("fault events (source, job) "
                       f"{[(D.FAULT_NAMES.get(s, s), hex(j)) for s, j in g]}, model "
                       f"{[(D.FAULT_NAMES.get(s, s), hex(j)) for s, j in x]}")
        else:
            for (_, s, j, info), e in zip(got_ev, exp_ev):
                if e.info_specified and info != e.info:
                    self.error(f"fault {D.FAULT_NAMES.get(s, s)} job {j:#x}: info {info:#x}, "
                               f"model {e.info:#x}")
        for r in (0, 1):
            m = model.rings[r]
            if m.size == 0:
                continue
            self.expect(regs.cons[r] == m.cons,
                        f"ring {r}: RING_CONS {regs.cons[r]}, model {m.cons}")
            # Ring state (unit page): halted after an abort of the ring's
            # job; running while the enabled ring has pending descriptors;
            # idle otherwise (at the end nothing is in the queue).
            m_state = m.state
            if m_state != D.RING_ST_HALTED:
                running = m.enable and m.pending()
                m_state = D.RING_ST_RUNNING if running else D.RING_ST_IDLE
            self.expect(regs.state[r] == m_state,
                        f"ring {r}: ring state {regs.state[r]}, model {m_state}")

    def check_final(self):
        for eng in range(self.p.PORTS):
            if self.outstanding[eng]:
                self.error(f"{ENG_NAMES[eng]}: {len(self.outstanding[eng])} commands never "
                           "completed")
        for (ring, eng), q in self.pending.items():
            left = [c.name for c in q if not c.aborted]
            if left:
                self.error(f"{ENG_NAMES[eng]}: ring {ring} commands never offered: {left[:6]}")

