"""Hsiao (72,64) SECDED code of the scratchpad, built from the code definition
of the scratchpad unit page (SECDED code): data bits 0..55 take the 56
weight-3 columns in ascending numeric order, data bits 56..63 the rotations of
8'h1F, check bit r the column 1 << r."""


class SpadSecded:
    """Column table, encoder and the classification of a set of flipped
    code bits (what the decoder must report)."""

    def __init__(self):
        weight3 = [c for c in range(256) if bin(c).count("1") == 3]
        rot = [((0x1F << s) | (0x1F >> (8 - s))) & 0xFF for s in range(8)]
        self.cols = weight3 + rot + [1 << r for r in range(8)]
        assert len(self.cols) == 72 and len(set(self.cols)) == 72

    def check_bits(self, data):
        chk = 0
        for i in range(64):
            if (data >> i) & 1:
                chk ^= self.cols[i]
        return chk

    def encode(self, data):
        return data | (self.check_bits(data) << 64)

    def syndrome(self, flips):
        s = 0
        for b in flips:
            s ^= self.cols[b]
        return s

    def classify(self, flips):
        """'ok', 'sbe' or 'dbe' for a code word with the bits ``flips``
        inverted."""
        s = self.syndrome(flips)
        if s == 0:
            return "ok"
        if bin(s).count("1") % 2 == 1 and s in self.cols:
            return "sbe"
        return "dbe"
