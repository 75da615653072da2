"""One task that drives the pause of several cocotbext-axi channels."""

import cocotb
from cocotb.triggers import RisingEdge


class NhPauseGroup:
    """Sets ``pause`` of each channel from its own pattern (an NhPause) at
    every rising edge of ``clock``, the channels in the given order.

    The values, and the point of each edge at which a channel's tasks see
    them, are those of one cocotbext-axi pause generator per channel
    (``set_pause_generator``) installed in the same order: those tasks are
    started one after the other, await nothing but the edge, and so run
    one after the other at every edge, before the channel tasks that
    started after them; this task runs at the same point and sets the
    values in the same order, drawing the same random numbers. One task
    instead of one per channel: the pause tasks were more than half of the
    task resumptions of a test with stalls on every channel.
    """

    def __init__(self, clock):
        self.clock = clock
        self._task = None

    def set(self, pairs):
        """Stop the current patterns and drive ``pairs`` ((channel,
        pattern), in order) from the next scheduling step on; a channel
        left out keeps its last pause value, as after the library's
        ``clear_pause_generator``."""
        if self._task is not None:
            self._task.cancel()
            self._task = None
        pairs = [(chan, iter(pattern)) for chan, pattern in pairs]
        if pairs:
            self._task = cocotb.start_soon(self._run(pairs))

    async def _run(self, pairs):
        edge = RisingEdge(self.clock)
        while True:
            for chan, pattern in pairs:
                chan.pause = next(pattern)
            await edge
