"""Parameters of the attention sequencer unit testbench per configuration
(the values of its unit.toml, from the specification's configuration
table)."""

import os

_TABLE = {
    "smallcell": dict(array_rows=4, spad_kb=16, max_tokens=256, max_heads=4),
    "macrocell": dict(array_rows=32, spad_kb=512, max_tokens=4096, max_heads=16),
}


class AttnParams:
    def __init__(self, name):
        self.name = name
        for key, value in _TABLE[name].items():
            setattr(self, key, value)
        self.spad_bytes = self.spad_kb * 1024
        self.spad_words = self.spad_bytes // 8

    @classmethod
    def from_env(cls):
        return cls(os.environ.get("NH_CONFIG", "smallcell"))
