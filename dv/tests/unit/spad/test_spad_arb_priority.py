"""Arbitration of one bank: every lane of every client keeps a request to the
same bank pending (reads and full writes of distinct words). Each grant must
go to a lane of the highest programmed priority among the requesting lanes,
and within that level to the first requesting lane after the previously
granted one in lane order (round robin, the pointer moving past the granted
lane after every grant). Run with the reset priorities, with the order
reversed, and with all levels equal; the bank grants one access every
cycle."""

import pyuvm

from spad_base_test import SpadBaseTest
from spad_params import CLIENTS, PRIO_RESET
from spad_req import SpadReq

CONFIGS = ("smallcell", "macrocell")
SEED_ARB_PRIORITY = 0xA4B

PRIO_SETS = (
    PRIO_RESET,
    {"dma": 0, "opa": 1, "opb": 1, "vec": 2, "sel": 3},
    {"dma": 1, "opa": 1, "opb": 1, "vec": 1, "sel": 1},
)


@pyuvm.test()
class TestSpadArbPriority(SpadBaseTest):
    """Priority plus round robin per bank, checked grant by grant."""

    SEED = SEED_ARB_PRIORITY
    CYCLE_LIMIT = 60_000
    PER_LANE = 24

    async def body(self):
        lanes = self.p.all_lanes()
        index = {cl: i for i, cl in enumerate(lanes)}
        for agent in self.env.clients.values():
            agent.valid_log = []
        bank = 3 % self.p.banks
        row = 0
        for prio in PRIO_SETS:
            await self.env.ctrl.set_prio(prio)
            await self.wait_idle(extra=2)
            for agent in self.env.clients.values():
                agent.valid_log.clear()
            start = len(self.sb.grant_log)
            for client, lane in lanes:
                for _ in range(self.PER_LANE):
                    addr = self.p.addr_of(bank, row % self.p.rows)
                    row += 1
                    write = self.rng.random() < 0.3
                    self.push(client, lane, SpadReq(write, addr, self.rand_word()))
            await self.wait_idle()
            self.check(self.sb.grant_log[start:], prio, index, len(lanes))

    def check(self, grants, prio, index, nlanes):
        requests = {}
        for client in CLIENTS:
            for cycle, valid, _ in self.env.clients[client].valid_log:
                for lane in range(self.p.lanes[client]):
                    if (valid >> lane) & 1:
                        requests.setdefault(cycle, set()).add(index[(client, lane)])
        level = [prio[c] for c, _ in sorted(index, key=index.get)]
        by_cycle = {}
        for cycle, client, lane, _ in grants:
            if cycle in by_cycle:
                self.sb.error(f"two grants of one bank in cycle {cycle}")
            by_cycle[cycle] = index[(client, lane)]
        last = None
        checked = 0
        for cycle in sorted(requests):
            req = requests[cycle]
            got = by_cycle.get(cycle)
            if got is None:
                self.sb.error(f"cycle {cycle}: requests {sorted(req)} and no grant")
                continue
            top = max(level[i] for i in req)
            cand = sorted(i for i in req if level[i] == top)
            if level[got] != top:
                self.sb.error(f"cycle {cycle}: lane {got} (priority {level[got]}) granted, "
                              f"requesters at priority {top}: {cand}")
            elif last is not None:
                after = [i for i in cand if i > last] or cand
                if got != after[0]:
                    self.sb.error(f"cycle {cycle}: lane {got} granted, round robin after "
                                  f"lane {last} gives {after[0]} of {cand}")
                checked += 1
            last = got
        self.logger.info(f"priorities {prio}: {checked} grants checked")
        assert checked > 0
