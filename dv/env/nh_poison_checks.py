"""Fault-state checks of the double-bit error tests against the model."""

from model import nh_desc as D


class NhPoisonChecks:
    """Mixin of a test class derived from NhBaseTest: the counters, status,
    events and first-error capture that one consumed double-bit error leaves,
    each compared with the model (module ``nh_ecc``).

    ``poison_counts`` and ``model_poison_counts`` read the SPAD_DBE and
    POISON counters and ECC_DBE_COUNT before and after a round;
    ``check_poison_faults`` compares the round's events at the fault
    manager's inputs, FLT_STATUS, the counters' rises and the capture with
    the model.
    """

    COUNTED = (D.FLT_SPAD_DBE, D.FLT_POISON)

    async def poison_counts(self):
        got = {n: await self.regs.rd(D.REG_FLT_COUNT0 + 4 * n) for n in self.COUNTED}
        got["dbe"] = await self.regs.rd(D.REG_ECC_DBE_COUNT)
        return got

    def model_poison_counts(self):
        got = {n: self.model.faults.counts[n] for n in self.COUNTED}
        got["dbe"] = self.model.reg_read(D.REG_ECC_DBE_COUNT)
        return got

    async def check_poison_faults(self, what, n_events, before, model_before, monitor):
        """The fault state of one round against the model: ``n_events`` is
        the model's event count before the round, ``before`` and
        ``model_before`` the counts before it, ``monitor`` the round's
        NhFaultEventMonitor. Returns the model's events (src, job, info),
        FLT_STATUS as read and the counts after the round."""
        exp_events = [(e.src, e.job, e.info) for e in self.model.faults.events[n_events:]]
        seen = [(e["src"], e["job"], e["info"]) for e in monitor.events]
        self.logger.info(f"{what}: model events {exp_events}, monitor {monitor.events}")
        self.sb.expect(sorted(seen) == sorted(exp_events),
                       f"{what}: events at the fault manager {seen}, model {exp_events}")
        status = await self.regs.rd(D.REG_FLT_STATUS)
        self.sb.expect(status == self.model.faults.status,
                       f"{what}: FLT_STATUS {status:#x}, model {self.model.faults.status:#x}")
        after, model_after = await self.poison_counts(), self.model_poison_counts()
        for key in before:
            rise, exp = after[key] - before[key], model_after[key] - model_before[key]
            name = "ECC_DBE_COUNT" if key == "dbe" else f"FLT_COUNT{key}"
            self.sb.expect(rise == exp, f"{what}: {name} rose by {rise}, model {exp}")
        got = await self.fault_record()
        fields = (got["valid"], got["src"], got["job"], got["info"])
        self.sb.expect(fields in [(1, ) + e for e in exp_events],
                       f"{what}: first-error capture {fields}, expected one of the model's "
                       f"events {exp_events}")
        return exp_events, status, after
