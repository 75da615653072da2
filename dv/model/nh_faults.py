"""Fault manager state of Nuthatch-NPU (Fault sources): per-source
severity, mask, sticky status, saturating counters and the first-error
capture."""

from dataclasses import dataclass

from . import nh_desc as d


# Default severity of every raised source, typed from the Fault sources
# table of the specification (the "Default" column). The reset values of
# FLT_SEV0 and FLT_SEV1 follow from it (``default_sev_words``); the pytest
# suite checks them against the headers' NH_SEV0_RESET and NH_SEV1_RESET.
# Unlisted sources (18..31) reset to log.
DEFAULT_SEVERITY = {
    "CMDQ_PARITY": d.SEV_ABORT,
    "DESC": d.SEV_ABORT,
    "FETCH": d.SEV_ABORT,
    "CPL_WRITE": d.SEV_ABORT,
    "DEADLINE": d.SEV_ABORT,
    "DMA_RD": d.SEV_ABORT,
    "DMA_WR": d.SEV_ABORT,
    "DMA_TIMEOUT": d.SEV_ABORT,
    "SPAD_SBE": d.SEV_LOG,
    "SPAD_DBE": d.SEV_ABORT,
    "POISON": d.SEV_ABORT,
    "WATCHDOG": d.SEV_ABORT,
    "CHECKSUM": d.SEV_ABORT,
    "FTAB": d.SEV_ABORT,
    "QUIESCE": d.SEV_FATAL,
    "REFETCH": d.SEV_ABORT,
    "SW_ABORT": d.SEV_ABORT,
    "LOCKSTEP": d.SEV_FATAL,
}

# Lockstep comparator output groups (command processor page, "Lockstep
# pair"): codes 0..4; an injection of a code 5..7 inverts nothing.
LS_GROUPS = ("ENG", "RD", "WR", "FLT", "STATUS")


def default_sev_words():
    """(FLT_SEV0, FLT_SEV1) reset values from DEFAULT_SEVERITY."""
    codes = {name: src for src, name in d.FAULT_NAMES.items()}
    words = [0, 0]
    for name, sev in DEFAULT_SEVERITY.items():
        src = codes[name]
        words[src // 16] |= sev << (2 * (src % 16))
    return tuple(words)


def lockstep_info(first, mask):
    """Info of a LOCKSTEP event: bits 2:0 the first differing group (the
    lowest code in the run's first cycle), bits 12:8 the mask of the groups
    that differed in that cycle (Fault sources, info table)."""
    if not 0 <= first < len(LS_GROUPS) or not mask >> first & 1:
        raise ValueError(f"lockstep_info: group {first} not in mask {mask:#x}")
    if mask >> len(LS_GROUPS) or mask & ((1 << first) - 1):
        raise ValueError(f"lockstep_info: group {first} is not the lowest of mask {mask:#x}")
    return (first << d.LS_INFO_GRP_LSB) | (mask << d.LS_INFO_MASK_LSB)


@dataclass
class FaultEvent:
    """One fault event as the fault manager receives it.  ``info_specified``
    is False where the model does not know the hardware's info (FETCH: the
    burst may start at an earlier descriptor; CMDQ_PARITY given by
    ``abort_job``: the failed entry; the vector unit's queue slot).  A test
    that knows the info and assigns ``info`` makes it specified."""

    src: int
    job: int
    info: int
    severity: int
    info_specified: bool = True

    def __setattr__(self, name, value):
        if name == "info" and "info" in self.__dict__:
            super().__setattr__("info_specified", True)
        super().__setattr__(name, value)

    @property
    def name(self):
        return d.FAULT_NAMES.get(self.src, str(self.src))


class FaultManager:
    """Fault status, mask, severities, first-error capture and counters."""

    def __init__(self):
        self.sev = [0] * d.FLT_NUM
        self.set_sev_words(*default_sev_words())
        self.mask = 0xFFFFFFFF
        self.status = 0
        self.first_valid = False
        self.first_src = 0
        self.first_job = 0
        self.first_info = 0
        self.counts = [0] * d.FLT_NUM
        self.fatal = False
        self.events = []

    def set_sev_words(self, sev0, sev1):
        for src in range(d.FLT_NUM):
            word = sev0 if src < 16 else sev1
            self.sev[src] = (word >> (2 * (src % 16))) & 3

    def sev_words(self):
        words = [0, 0]
        for src in range(d.FLT_NUM):
            words[src // 16] |= (self.sev[src] & 3) << (2 * (src % 16))
        return words

    def event(self, src, job, info, info_specified=True):
        """Record one event; return its severity."""
        severity = self.sev[src]
        self.events.append(FaultEvent(src, job, info, severity, info_specified))
        self.status |= 1 << src
        self.counts[src] = min(self.counts[src] + 1, 0xFFFF)
        if not self.first_valid:
            self.first_valid = True
            self.first_src = src
            self.first_job = job
            self.first_info = info & ((1 << d.FLT_INFO_W) - 1)
        if severity >= d.SEV_FATAL:  # 3 is treated as fatal
            self.fatal = True
        return severity

    def spad_event(self, src, info, job=None):
        """A scratchpad event (SPAD_SBE, SPAD_DBE): it names the job that runs
        when the scratchpad raises it (one job runs at a time), or carries
        the no-job value FLT_NO_JOB (bit 8 of the job field) when ``job`` is
        None. The model has no timing, so the caller says which job ran."""
        return self.event(src, d.FLT_NO_JOB if job is None else job, info)

    def raises_irq(self, src):
        return bool((self.mask >> src) & 1)
