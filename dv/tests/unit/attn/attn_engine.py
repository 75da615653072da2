"""Engine stub of the attention sequencer unit testbench: one owned engine
issue port (DMA0..DMA3, ARRAY or VECTOR) as Unit interfaces, "Engine issue
ports", specifies it from the engine's side."""

from dataclasses import dataclass


@dataclass
class StubJob:
    key: object
    done: int
    status: int
    flag_at: int = -1
    flags: int = 0


class EngineStub:
    """Accepts offers with a random ready and completes them in order.

    ``ready`` rises with probability ``ready_prob`` per cycle while the stub
    holds fewer than ``depth`` commands and, once high, stays high until a
    command is taken or ``abort_req`` rises (the rule of the issue ports).
    Each accepted command completes ``latency`` cycles after the previous
    completion or its acceptance, whichever is later (the engine works one
    command at a time), with the status ``status_of(key)`` gives; the
    VECTOR stub pulses ``att_flag_valid`` with ``flags_of(key)`` two cycles
    (or ``flag_lead_of(key)`` cycles, at the earliest the cycle after the
    acceptance) before the completion of an ATT_FLAG. ``latency`` is a (low, high)
    range or the value ``latency_of(key)`` returns for that command. With
    ``serial`` the latency counts from the previous completion (an engine
    that starts a command only when the previous one is done).
    """

    def __init__(self, index, rng, ready_prob=0.7, latency=(2, 12), depth=6):
        self.index = index
        self.rng = rng
        self.ready_prob = ready_prob
        self.latency = latency
        self.depth = depth
        self.serial = False
        self.drop_prob = 0.0
        self.latency_of = lambda key: None
        self.status_of = lambda key: 0
        self.flags_of = lambda key: 0
        self.flag_lead_of = lambda key: None
        self.ready = 0
        self.jobs = []
        self.last_done = 0
        self.flag_key = None

    def reset(self):
        self.ready = 0
        self.jobs = []

    def drive(self, now, abort):
        """(ready, completed job or None, flag_valid, flags) for cycle ``now``."""
        if abort:
            self.ready = 0
            self.jobs = []
            self.last_done = 0
            return 0, None, 0, 0
        if not self.ready and len(self.jobs) < self.depth:
            self.ready = int(self.rng.random() < self.ready_prob)
        elif self.ready and self.drop_prob and self.rng.random() < self.drop_prob:
            self.ready = 0
        done = None
        if self.jobs and self.jobs[0].done <= now:
            done = self.jobs.pop(0)
        flag_valid = flags = 0
        self.flag_key = None
        for job in self.jobs:
            if job.flag_at == now:
                flag_valid, flags = 1, job.flags
                self.flag_key = job.key
        return self.ready, done, flag_valid, flags

    def accept(self, now, key, is_flag=False):
        self.ready = 0
        lat = self.latency_of(key)
        if lat is None:
            lat = int(self.rng.integers(self.latency[0], self.latency[1] + 1))
        lat = max(lat, 3 if is_flag else 1)
        if self.serial:
            done = max(now, self.last_done) + lat
        else:
            done = max(now + lat, self.last_done + 1)
        self.last_done = done
        job = StubJob(key, done, int(self.status_of(key)))
        if is_flag:
            lead = self.flag_lead_of(key) or 2
            job.flag_at = max(now + 1, done - lead)
            job.flags = int(self.flags_of(key))
        self.jobs.append(job)
        return job
