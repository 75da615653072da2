"""Random stall pattern for the pause generators of cocotbext-axi channels."""


class NhPause:
    """Endless iterator of booleans: True pauses the channel for that cycle.

    Each cycle outside a stall starts one with probability ``prob``; a stall
    lasts 1 to ``max_len`` cycles. ``rng`` is a numpy Generator (fixed seed).
    """

    def __init__(self, rng, prob, max_len=8):
        self.rng = rng
        self.prob = float(prob)
        self.max_len = max(1, int(max_len))
        self.left = 0
        # Draw random numbers in blocks: one call per cycle would dominate the
        # simulation time of long tests.
        self.block = []

    def __iter__(self):
        return self

    def _draw(self):
        if not self.block:
            self.block = list(self.rng.random(1024))
        return self.block.pop()

    def __next__(self):
        if self.left > 0:
            self.left -= 1
            return True
        if self.prob > 0.0 and self._draw() < self.prob:
            self.left = int(self._draw() * self.max_len)
            return True
        return False
