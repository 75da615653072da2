"""Behaviour of one engine model of the command processor testbench."""

from dataclasses import dataclass, field


@dataclass
class CpEngineCfg:
    """``ready_prob``: probability per cycle that ``cmd_ready`` is high.
    ``cpl_delay``: cycles from acceptance to the completion pulse (drawn per
    command; completions stay in acceptance order). ``status``: completion
    status per descriptor uid (default OK). ``hold``: uids whose completion
    waits until the test releases them. ``quiesce_delay``: cycles from
    ``abort_req`` to ``quiesced``. ``never_quiesce``: ``quiesced`` stays low
    through an abort."""

    ready_prob: float = 1.0
    cpl_delay: tuple = (1, 12)
    status: dict = field(default_factory=dict)
    hold: set = field(default_factory=set)
    quiesce_delay: tuple = (1, 20)
    never_quiesce: bool = False
