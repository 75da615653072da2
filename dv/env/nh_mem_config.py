"""Configuration of the AXI4 memory agent."""


class NhMemConfig:
    """Latency, back-pressure, ordering and error injection of the memory.

    Latencies are core cycles from the address handshake to the first R beat
    or to the B response, drawn per burst in [min, max]. ``*_stall`` is the
    probability per cycle that a channel starts a stall (READY low on AR, AW
    and W; VALID held off on R and B), of up to ``stall_len`` cycles.
    ``reorder`` returns bursts of different IDs in random order; ``interleave``
    switches between ready read bursts beat by beat. Error regions are
    (lo, hi, kind, side): a burst whose span touches [lo, hi) answers ``kind``
    ('slverr', 'decerr' or 'drop': no response at all) on side 'read',
    'write' or 'both'.
    """

    def __init__(self, **kwargs):
        self.rd_lat = (4, 24)
        self.wr_lat = (2, 16)
        self.ar_stall = 0.0
        self.r_stall = 0.0
        self.aw_stall = 0.0
        self.w_stall = 0.0
        self.b_stall = 0.0
        self.stall_len = 6
        self.reorder = True
        self.interleave = True
        self.errors = []
        self.size = 16 << 20
        for key, value in kwargs.items():
            if not hasattr(self, key):
                raise AttributeError(f"no memory setting {key!r}")
            setattr(self, key, value)

    @classmethod
    def quiet(cls, **kwargs):
        """No stalls, fixed latency, in order: for throughput measurements."""
        base = dict(rd_lat=(1, 1), wr_lat=(1, 1), reorder=False, interleave=False)
        base.update(kwargs)
        return cls(**base)

    @classmethod
    def stressed(cls, **kwargs):
        """Random latency, stalls on every channel, reordering, interleaving."""
        base = dict(
            rd_lat=(2, 40), wr_lat=(1, 30), ar_stall=0.15, r_stall=0.15, aw_stall=0.15,
            w_stall=0.15, b_stall=0.15, reorder=True, interleave=True,
        )  # yapf: disable
        base.update(kwargs)
        return cls(**base)

    def add_error(self, lo, hi, kind, side="both"):
        if kind not in ("slverr", "decerr", "drop"):
            raise ValueError(f"unknown error kind {kind!r}")
        if side not in ("read", "write", "both"):
            raise ValueError(f"unknown side {side!r}")
        self.errors.append((int(lo), int(hi), kind, side))

    def error_of(self, lo, hi, side):
        """Error kind for a burst covering [lo, hi) on ``side``, else None."""
        for e_lo, e_hi, kind, e_side in self.errors:
            if e_side in (side, "both") and lo < e_hi and e_lo < hi:
                return kind
        return None
