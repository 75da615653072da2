"""Scoreboard of the scratchpad: applies every grant to the reference in
grant order, expects each read's response on its lane exactly NH_SPAD_RD_LAT
cycles after the grant (and no response otherwise), compares data and
poison, and matches the fault events against the events the reference
predicts (source, client, word address)."""

from collections import deque

import pyuvm

from model import nh_desc as D
from spad_params import CLIENT_CODE
from spad_ref import SpadRef

# An event leaves S4 at grant + 4 and reaches the port at grant + 6 at the
# earliest; the bound on the late side only catches a lost event.
EVENT_MIN_DELAY = 6
EVENT_MAX_DELAY = 400


class SpadScoreboard(pyuvm.uvm_component):
    """Collects errors instead of stopping at the first, so a test reports
    every mismatch; the base test fails when any was collected."""

    def __init__(self, name, parent, params):
        super().__init__(name, parent)
        self.p = params
        self.ref = SpadRef(params)
        self.errors = []
        self.expect = {(c, lane): deque() for c, lane in params.all_lanes()}
        self.exp_count = {c: 0 for c in CLIENT_CODE}
        self.events_expected = []
        self.events_seen = []
        self.scrub_events = []
        self.grant_log = []
        self.reads_checked = 0
        self.log_grants = True
        self.check_data = True
        self.in_reset = False

    def error(self, msg):
        if len(self.errors) < 50:
            self.logger.error(msg)
        self.errors.append(msg)

    def reset(self, in_reset):
        """A reset during traffic drops every access in flight and clears the
        event queues and any armed injection; the words are zero after the
        new sweep. While ``in_reset``, no response may come."""
        self.in_reset = in_reset
        self.ref = SpadRef(self.p)
        for q in self.expect.values():
            q.clear()
        self.exp_count = {c: 0 for c in CLIENT_CODE}
        self.events_expected = []

    # -------------------------------------------------------------- grants
    def grant(self, cycle, client, lane, req):
        if self.in_reset:
            return
        if self.log_grants:
            self.grant_log.append((cycle, client, lane, req))
        code = CLIENT_CODE[client]
        if req.write:
            ev = self.ref.write(req.addr, req.wdata, req.wmask)
        else:
            poison, data, ev = self.ref.read(req.addr)
            self.expect[(client, lane)].append((cycle + self.p.rd_lat, req, poison, data))
            self.exp_count[client] += 1
        if ev is not None:
            self.events_expected.append([ev, code, req.addr, cycle])

    def expecting(self, client):
        return self.exp_count[client] > 0

    def response_cycle(self, cycle, client, lane, valid, rdata, poison):
        if self.in_reset:
            if valid:
                self.error(f"{client}{lane}: response in cycle {cycle} during reset")
            return
        q = self.expect[(client, lane)]
        due = q[0][0] if q else None
        if valid:
            if due != cycle:
                self.error(f"{client}{lane}: response in cycle {cycle}, expected "
                           f"{'none' if due is None else due}")
                if due is not None and due < cycle:
                    q.popleft()
                    self.exp_count[client] -= 1
                return
            _, req, exp_poison, exp_data = q.popleft()
            self.exp_count[client] -= 1
            self.reads_checked += 1
            if bool(poison) != bool(exp_poison):
                self.error(f"{client}{lane}: read of {req.addr:#x} poison {poison}, expected "
                           f"{int(exp_poison)} (cycle {cycle})")
            elif not exp_poison and self.check_data and rdata != exp_data:
                self.error(f"{client}{lane}: read of {req.addr:#x} data {rdata:#018x}, "
                           f"expected {exp_data:#018x} (cycle {cycle})")
        elif due is not None and due <= cycle:
            self.error(f"{client}{lane}: no response in cycle {due} for the read of "
                       f"{q[0][1].addr:#x}")
            q.popleft()
            self.exp_count[client] -= 1

    # -------------------------------------------------------------- events
    def event(self, cycle, kind, client, addr):
        if self.in_reset:
            self.error(f"{kind} event in cycle {cycle} during reset")
            return
        self.events_seen.append((cycle, kind, client, addr))
        if client == D.SC_SCRUB:
            outcome, _ = self.ref.state(addr)
            if outcome != kind:
                self.error(f"scrub {kind} event for {addr:#x}, reference word is {outcome}")
            if kind == "sbe":
                self.ref.scrub_corrected(addr)
            self.scrub_events.append((cycle, kind, addr))
            return
        for i, (ekind, eclient, eaddr, gcycle) in enumerate(self.events_expected):
            if (ekind, eclient, eaddr) == (kind, client, addr):
                if cycle < gcycle + EVENT_MIN_DELAY:
                    self.error(f"{kind} event for {addr:#x} in cycle {cycle}, access "
                               f"granted in {gcycle}")
                del self.events_expected[i]
                return
        self.error(f"unexpected {kind} event client {client} address {addr:#x} "
                   f"in cycle {cycle}")

    def check_late(self, cycle):
        for ekind, eclient, eaddr, gcycle in self.events_expected:
            if cycle > gcycle + EVENT_MAX_DELAY:
                self.error(f"missing {ekind} event client {eclient} address {eaddr:#x} "
                           f"(access granted in cycle {gcycle})")
                self.events_expected.remove([ekind, eclient, eaddr, gcycle])
                return

    def final_check(self, inj_done_count):
        for (client, lane), q in self.expect.items():
            for due, req, _, _ in q:
                self.error(f"{client}{lane}: response for {req.addr:#x} due in {due} "
                           "never came")
        for ekind, eclient, eaddr, gcycle in self.events_expected:
            self.error(f"missing {ekind} event client {eclient} address {eaddr:#x} "
                       f"(granted in cycle {gcycle})")
        if inj_done_count != self.ref.inj_hits:
            self.error(f"inj_done pulsed {inj_done_count} times, {self.ref.inj_hits} "
                       "injections expected")
