"""Parameters of one DMA unit configuration (Parameters of nh_npu_top)."""

import os

_TABLE = {
    "smallcell": dict(data_w=64, id_w=3, rd_bursts=4, wr_bursts=2, spad_kb=16, banks=4, tb_lanes=1,
                      max_burst_beats=16),
    "macrocell": dict(data_w=256, id_w=5, rd_bursts=16, wr_bursts=8, spad_kb=512, banks=16,
                      tb_lanes=4, max_burst_beats=256),
}


class DmaParams:
    """Beat size, burst pool sizes, scratchpad size and lanes."""

    def __init__(self, name):
        t = _TABLE[name]
        self.name = name
        self.data_w = t["data_w"]
        self.beat = t["data_w"] // 8
        self.id_w = t["id_w"]
        self.rd_bursts = t["rd_bursts"]
        self.wr_bursts = t["wr_bursts"]
        self.spad_bytes = t["spad_kb"] * 1024
        self.spad_words = self.spad_bytes // 8
        self.waddr_w = self.spad_words.bit_length() - 1
        self.banks = t["banks"]
        self.tb_lanes = t["tb_lanes"]
        # Longest AXI burst of the configuration (MAX_BURST_BEATS)
        self.max_burst_beats = t["max_burst_beats"]
        # The command processor port uses read ID RD_BURSTS and write ID
        # WR_BURSTS (Command processor memory port).
        self.cp_rd_id = self.rd_bursts
        self.cp_wr_id = self.wr_bursts

    @classmethod
    def from_env(cls):
        return cls(os.environ.get("NH_CONFIG", "smallcell"))
