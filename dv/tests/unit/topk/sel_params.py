"""Parameters of the SELECT engine unit testbench per configuration (the
values of its unit.toml, from the specification's configuration table)."""

import os

_TABLE = {
    "smallcell": dict(sel_cmps=2, max_tokens=256, max_heads=4, spad_kb=16),
    "macrocell": dict(sel_cmps=8, max_tokens=4096, max_heads=16, spad_kb=512),
}


class SelParams:
    def __init__(self, name):
        self.name = name
        for key, value in _TABLE[name].items():
            setattr(self, key, value)
        self.spad_bytes = self.spad_kb * 1024

    @classmethod
    def from_env(cls):
        return cls(os.environ.get("NH_CONFIG", "smallcell"))
