"""One word access of a scratchpad client lane."""

from dataclasses import dataclass


@dataclass
class SpadReq:
    """A read (``write`` False) or a write with its byte mask; ``gap`` idle
    cycles are left before it is presented. The agent holds it pending and
    stable until granted (the rule for a client that keeps a request
    pending)."""

    write: bool
    addr: int
    wdata: int = 0
    wmask: int = 0xFF
    gap: int = 0
    tag: object = None

    @property
    def partial(self):
        return self.write and self.wmask != 0xFF
