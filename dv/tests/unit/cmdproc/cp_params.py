"""Parameters of one command processor unit configuration (Parameters of
nh_npu_top; the command processor unit page)."""

import os

from model import nh_desc as D

_TABLE = {
    "smallcell": dict(data_w=64),
    "macrocell": dict(data_w=256),
}

# ENG_PRESENT of unit.toml: DMA0..DMA3, ARRAY, VECTOR and CTRL.
ENG_PRESENT = 0x13F


class CpParams:
    """AXI beat size, engines present, queue depth."""

    QUEUE_DEPTH = 16
    PORTS = D.DEFS["NH_ENG_NUM"] - 1  # engine issue ports (every engine but CTRL)

    def __init__(self, name):
        t = _TABLE[name]
        self.name = name
        self.data_w = t["data_w"]
        self.beat = self.data_w // 8
        self.eng_present = ENG_PRESENT

    def present(self, eng):
        return bool((self.eng_present >> eng) & 1)

    @classmethod
    def from_env(cls):
        return cls(os.environ.get("NH_CONFIG", "smallcell"))
