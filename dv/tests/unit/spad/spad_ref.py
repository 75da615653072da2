"""Transaction-level reference of the scratchpad, written from the
specification (Scratchpad client ports; scratchpad unit page, RAM port
schedule and read-modify-write, Ordering and forwarding, Error injection).

Accesses take effect in grant order. Each word holds its intended 64-bit data
and the set of code bits flipped by injection; the code definition decides
what a read returns and which event it raises.
"""

from spad_secded import SpadSecded

WORD_MASK = (1 << 64) - 1


class SpadRef:
    """Dictionary of words (zero after the init sweep), byte-mask merge,
    injection and the SECDED outcome of every access."""

    def __init__(self, params):
        self.p = params
        self.code = SpadSecded()
        self.data = {}
        self.flips = {}
        self.inj = None  # pending injection: dict(bank_mode, addr, bits)
        self.inj_hits = 0

    # --------------------------------------------------------------- state
    def state(self, addr):
        """(outcome, value) of the stored word: outcome 'ok', 'sbe' or 'dbe';
        value is the corrected data (None when poisoned)."""
        data = self.data.get(addr, 0)
        flips = self.flips.get(addr, ())
        outcome = self.code.classify(flips)
        if outcome == "ok":
            return "ok", data
        if outcome == "sbe":
            # The stored data field is the intended data: correcting the one
            # flipped bit (data or check) gives it back.
            return "sbe", data
        return "dbe", None

    def arm(self, bank_mode, addr, double, bit0, bit1):
        bits = set()
        if bit0 <= 71:
            bits.add(bit0)
        if double and bit1 <= 71:
            bits.add(bit1)
        self.inj = dict(bank_mode=bank_mode, addr=addr, bits=bits)

    def _selected(self, addr):
        if self.inj is None:
            return False
        if self.inj["bank_mode"]:
            return self.inj["addr"] == self.p.bank_of(addr)
        return self.inj["addr"] == addr

    def _store(self, addr, value):
        """A RAM write of ``value`` (the injection applies here)."""
        self.data[addr] = value
        flips = ()
        if self._selected(addr):
            # Flipping a bit twice restores it, so duplicates cancel.
            flips = tuple(sorted(self.inj["bits"]))
            self.inj = None
            self.inj_hits += 1
        self.flips[addr] = flips

    # ------------------------------------------------------------ accesses
    def read(self, addr):
        """Expected (poison, data, event) of a read; event None, 'sbe' or
        'dbe'. Reads do not repair the word."""
        outcome, value = self.state(addr)
        if outcome == "dbe":
            return True, None, "dbe"
        return False, value, ("sbe" if outcome == "sbe" else None)

    def write(self, addr, wdata, wmask):
        """A full (mask 0xFF) or partial write; returns the event it raises."""
        if wmask == 0xFF:
            self._store(addr, wdata & WORD_MASK)
            return None
        outcome, value = self.state(addr)
        if outcome == "dbe":
            # The word keeps its uncorrectable error; nothing is written.
            return "dbe"
        merged = value
        for byte in range(8):
            if (wmask >> byte) & 1:
                sel = 0xFF << (8 * byte)
                merged = (merged & ~sel) | (wdata & sel)
        self._store(addr, merged & WORD_MASK)
        return "sbe" if outcome == "sbe" else None

    def scrub_corrected(self, addr):
        """A scrub write-back of a corrected word (seen as its SBE event)."""
        outcome, value = self.state(addr)
        if outcome == "sbe":
            self._store(addr, value)

    def backdoor(self, addr, value):
        self.data[addr] = value & WORD_MASK
        self.flips[addr] = ()
