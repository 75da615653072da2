"""Parameters of the configuration under test."""

import os


class NhDutConfig:
    """The top-level parameters of one shipped configuration.

    The values are the specification's table of ``nh_npu_top`` parameters;
    ``from_env()`` picks the configuration the runner built (``NH_CONFIG``).
    """

    _TABLE = {
        "macrocell": dict(
            array_rows=32, array_cols=16, axi_data_w=256, axi_id_w=5, spad_kb=512,
            spad_banks=16, rd_bursts=16, wr_bursts=8, sel_cmps=8, vec_lanes=32,
            max_tokens=4096, max_heads=16,
        ),
        "smallcell": dict(
            array_rows=4, array_cols=4, axi_data_w=64, axi_id_w=3, spad_kb=16,
            spad_banks=4, rd_bursts=4, wr_bursts=2, sel_cmps=2, vec_lanes=4,
            max_tokens=256, max_heads=4,
        ),
    }  # yapf: disable

    def __init__(self, name):
        if name not in self._TABLE:
            raise ValueError(f"unknown configuration {name!r}")
        self.name = name
        for key, value in self._TABLE[name].items():
            setattr(self, key, value)
        self.beat_bytes = self.axi_data_w // 8
        self.spad_bytes = self.spad_kb * 1024

    @classmethod
    def from_env(cls):
        return cls(os.environ.get("NH_CONFIG", "smallcell"))

    def cfg_registers(self):
        """Expected CFG0..CFG3 readback (register map, identification block)."""
        return [
            (self.array_cols << 16) | self.array_rows,
            (self.spad_kb << 16) | self.axi_data_w,
            (self.sel_cmps << 24) | (self.wr_bursts << 16) | (self.rd_bursts << 8)
            | self.spad_banks,
            (self.max_tokens << 16) | (self.max_heads << 8) | self.vec_lanes,
        ]
