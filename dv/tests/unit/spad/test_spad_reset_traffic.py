"""Reset under traffic (scratchpad unit page, Zero sweep): with random reads,
full and partial writes pending on every lane, an injection armed and an
injected single-bit error stored, rst is raised for a few cycles. From the
second reset cycle on no response and no fault event may come (the outputs
of the first reset cycle are still the registered values of before), the
sweep must start again: spad_init_done low, no grant before it rises exactly
ROWS cycles after the first cycle with rst low, every word zero without ECC
event (the stored error is gone), the armed injection cleared (a later write
to its word is not injected and inj_done does not pulse). Random traffic
then runs against a fresh reference."""

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from spad_base_test import SpadBaseTest
from spad_req import SpadReq

CONFIGS = ("smallcell", "macrocell")
SEED_RESET_TRAFFIC = 0x7E5E


@pyuvm.test()
class TestSpadResetTraffic(SpadBaseTest):
    """Reset in the middle of traffic; sweep, zero words, no stale output."""

    SEED = SEED_RESET_TRAFFIC
    CYCLE_LIMIT = 120_000

    def traffic(self, pool, per_lane):
        for client, lane in self.p.all_lanes():
            for _ in range(per_lane):
                addr = pool[int(self.rng.integers(0, len(pool)))]
                r = self.rng.random()
                if r < 0.4:
                    req = SpadReq(False, addr)
                elif r < 0.7:
                    req = SpadReq(True, addr, self.rand_word())
                else:
                    req = SpadReq(True, addr, self.rand_word(), int(self.rng.integers(0, 0xFF)))
                self.push(client, lane, req)

    async def body(self):
        p = self.p
        ctrl = self.env.ctrl
        pool = [int(a) for a in self.rng.choice(p.words, size=40, replace=False)]
        victim = pool[0]
        armed = pool[1]
        # A stored single-bit error, then an injection left armed.
        await ctrl.arm(victim, 17)
        await ClockCycles(self.dut.clk, 3)
        self.write("dma", 0, victim, self.rand_word())
        await self.wait_idle(extra=8)
        await ctrl.arm(armed, 3, 4, double=True)
        rest = [a for a in pool if a != armed]
        self.traffic(rest, 200)
        await ClockCycles(self.dut.clk, 60)
        # Reset in the middle of it.
        await RisingEdge(self.dut.clk)
        self.dut.rst.value = 1
        ctrl.in_reset = True
        await RisingEdge(self.dut.clk)
        self.sb.reset(True)
        for agent in self.env.clients.values():
            agent.flush()
        await ClockCycles(self.dut.clk, 6)
        if int(self.dut.spad_init_done.value):
            self.sb.error("spad_init_done high during reset")
        ctrl.reset_monitor()
        await RisingEdge(self.dut.clk)
        self.dut.rst.value = 0
        release = self.cycle()
        ctrl.in_reset = False
        self.sb.reset(False)
        self.sb.grant_log.clear()
        # Requests pending through the sweep.
        for client, lane in p.all_lanes():
            self.read(client, lane, pool[int(self.rng.integers(0, len(pool)))])
        await self.wait_init()
        await self.wait_idle(extra=10)
        if ctrl.init_done_cycle != release + p.rows:
            self.sb.error(f"spad_init_done in cycle {ctrl.init_done_cycle} after the reset, "
                          f"expected {release + p.rows}")
        first = min(g[0] for g in self.sb.grant_log)
        if first < ctrl.init_done_cycle:
            self.sb.error(f"grant in cycle {first} before spad_init_done")
        # Every word used before the reset reads zero, with no event.
        lanes = p.all_lanes()
        for i, addr in enumerate(pool):
            self.read(*lanes[i % len(lanes)], addr)
        # The old injection is gone: this write is stored as it is.
        self.write("sel", 0, armed, self.rand_word(), gap=4)
        self.read("opa", 0, armed, gap=8)
        await self.wait_idle(extra=20)
        if ctrl.inj_done_cycles:
            self.sb.error(f"inj_done after the reset in cycles {ctrl.inj_done_cycles}")
        self.traffic(pool, 150)
        await self.wait_idle()
        late = [e for e in self.sb.events_seen if e[0] > release]
        if late:
            self.sb.error(f"ECC events after the reset: {late[:4]}")
