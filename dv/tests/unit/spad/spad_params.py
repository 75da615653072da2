"""Sizes of one scratchpad configuration (Scratchpad client ports and the
scratchpad unit page, Parameters and derived sizes)."""

import os

from model import nh_desc as D

CLIENTS = ("dma", "opa", "opb", "vec", "sel")
CLIENT_CODE = {
    "dma": D.SC_DMA,
    "opa": D.SC_OPA,
    "opb": D.SC_OPB,
    "vec": D.SC_VEC,
    "sel": D.SC_SEL,
}
# SPAD_PRIO reset value from the specification: DMA 2, OPA 3, OPB 3, VEC 2, SEL 1.
PRIO_RESET = {"dma": 2, "opa": 3, "opb": 3, "vec": 2, "sel": 1}

_TABLE = {
    "smallcell": dict(kb=16, banks=4, lanes={"dma": 1, "opa": 1, "opb": 2, "vec": 1, "sel": 1}),
    "macrocell": dict(kb=512, banks=16, lanes={"dma": 4, "opa": 4, "opb": 3, "vec": 4, "sel": 1}),
}


class SpadParams:
    """Word count, bank count, lane counts and the address mapping."""

    def __init__(self, name):
        t = _TABLE[name]
        self.name = name
        self.words = t["kb"] * 128
        self.banks = t["banks"]
        self.bank_bits = self.banks.bit_length() - 1
        self.waddr_w = self.words.bit_length() - 1
        self.rows = self.words // self.banks
        self.lanes = dict(t["lanes"])
        self.rd_lat = D.SPAD_RD_LAT

    @classmethod
    def from_env(cls):
        return cls(os.environ.get("NH_CONFIG", "smallcell"))

    def bank_of(self, addr):
        b = self.bank_bits
        mask = self.banks - 1
        return (addr & mask) ^ ((addr >> b) & mask)

    def row_of(self, addr):
        return addr >> self.bank_bits

    def addr_of(self, bank, row):
        """Word address of (bank, row): {row, bank ^ row[B-1:0]}."""
        return (row << self.bank_bits) | (bank ^ (row & (self.banks - 1)))

    def prio_word(self, prio):
        """spad_prio value (2 bits per client in NH_SC_* order)."""
        value = 0
        for name, level in prio.items():
            value |= (level & 3) << (2 * CLIENT_CODE[name])
        return value

    def all_lanes(self):
        """(client, lane) for every lane, in the unit's lane order."""
        return [(c, i) for c in CLIENTS for i in range(self.lanes[c])]
