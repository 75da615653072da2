"""DMA copy traffic ordered by semaphores, for tests that check its data."""

from model import nh_desc as D


def semaphore_copies(test, job, blocks, block_bytes, spad_lo, spad_hi, sems=(2, 3),
                     max_len=7, dsts=None, srcs=None):
    """Descriptors that read ``blocks`` random blocks into the scratchpad
    region [spad_lo, spad_hi) and write each back to fresh memory: block i
    is read on channel i % 2, which signals ``sems[i % 2]``, and written on
    channel 2 + i % 2, which waits on it. Each channel runs its commands in
    order, so the n-th write of a channel waits for the n-th read of its
    partner channel: every write stores the data just read, with reads and
    writes of different blocks in flight at once. The (lo, hi) memory range
    of every destination is appended to ``dsts`` and every source address to
    ``srcs`` when given."""
    if blocks * block_bytes > spad_hi - spad_lo:
        # A shared slot would let a later read overwrite a block before its
        # write has read it (nothing orders a read after another channel's
        # write).
        raise ValueError("semaphore_copies: the region does not hold every block")
    body = []
    for i in range(blocks):
        src = test.builder.put(test.fill_random(block_bytes), offset=i % 8)
        dst = test.builder.alloc(block_bytes + 8, offset=(3 * i) % 8)
        if dsts is not None:
            dsts.append((dst, dst + block_bytes))
        if srcs is not None:
            srcs.append(src)
        spad = spad_lo + i * block_bytes
        body.append(D.dma(job, i % 2, "rd", src, spad, block_bytes, max_len=max_len,
                          signal=sems[i % 2]))
        body.append(D.dma(job, 2 + i % 2, "wr", dst, spad, block_bytes, max_len=max_len,
                          wait=sems[i % 2]))
    return body
