"""AXI4 read bytes per memory address range, from the memory agent's read
log (``NhMemAgent.rd_log``: one entry per AR handshake with its address and
beat count).

A burst's bytes are its beats times the data bus width (every R beat moves
a whole bus word, whatever part of it the DMA keeps), so the count is the
read bus traffic. A burst belongs to the first named range that holds its
beat-aligned start address; a burst in no range is counted under
``OTHER``. ``expect_rows`` gives the same measure for a list of memory
rows under the burst split rule of Descriptors, jobs and numerics (DMA),
so that a test states the bytes of the fetches a specification lists and
compares them with what was read."""

from model import nh_dma_model

OTHER = "other"


class NhAxiReadCounter:
    """Read bytes and bursts per named address range since ``mark``."""

    def __init__(self, mem, beat_bytes, max_burst_beats, max_len=255):
        self.mem = mem
        self.beat_bytes = beat_bytes
        self.max_burst_beats = max_burst_beats
        self.max_len = max_len
        self.start = len(mem.rd_log)

    def mark(self):
        """Count from the next read burst on."""
        self.start = len(self.mem.rd_log)
        return self.start

    def bursts(self, lo, hi, start=None):
        """Read bursts since ``start`` (default: the mark) whose beat-aligned
        start address lies in [lo, hi)."""
        beat = self.beat_bytes
        first = self.start if start is None else start
        return [b for b in self.mem.rd_log[first:] if lo <= b["addr"] - b["addr"] % beat < hi]

    def count(self, ranges, start=None):
        """{name: (bytes, bursts)} for ``ranges`` ({name: (lo, hi)}) and
        ``OTHER``, over the bursts since ``start`` (default: the mark)."""
        beat = self.beat_bytes
        first = self.start if start is None else start
        out = {name: [0, 0] for name in list(ranges) + [OTHER]}
        for b in self.mem.rd_log[first:]:
            base = b["addr"] - b["addr"] % beat
            name = next((n for n, (lo, hi) in ranges.items() if lo <= base < hi), OTHER)
            out[name][0] += b["beats"] * beat
            out[name][1] += 1
        return {name: tuple(v) for name, v in out.items()}

    def expect_rows(self, rows):
        """(bytes, bursts) of reading the memory rows ``rows`` (an iterable
        of (address, bytes)) one DMA row each, every row split by the burst
        split rule at MAX_LEN ``max_len``."""
        total = bursts = 0
        for addr, nbytes in rows:
            for b in nh_dma_model.split_row(int(addr), int(nbytes), self.beat_bytes,
                                            self.max_len, self.max_burst_beats):
                total += b.beats * self.beat_bytes
                bursts += 1
        return total, bursts
