"""Ring and job builder on top of model.nh_desc."""

import numpy as np

from model import nh_desc


class NhJobBuilder:
    """Places data, descriptors and completion-record slots in memory.

    Every write goes to each of ``targets`` (the memory agent and the model),
    so the DUT and the model start from the same image. Memory map: ring 0 at
    RING0_BASE, ring 1 at RING1_BASE, completion records from REC_BASE, test
    data from DATA_BASE (bump allocation, 64-byte aligned by default).
    """

    RING0_BASE = 0x0001_0000
    RING1_BASE = 0x0002_0000
    REC_BASE = 0x0003_0000
    DATA_BASE = 0x0010_0000

    def __init__(self, targets, ring_sizes=(16, 16), mem_size=16 << 20):
        self.targets = list(targets)
        self.rings = [
            nh_desc.Ring(self.RING0_BASE, ring_sizes[0]),
            nh_desc.Ring(self.RING1_BASE, ring_sizes[1]),
        ]
        self.mem_size = mem_size
        self._data_next = self.DATA_BASE
        self._rec_next = self.REC_BASE
        # (record address, job id, ring) of every JOB_END placed
        self.records = []

    # ------------------------------------------------------------ memory
    def write(self, addr, data):
        for tgt in self.targets:
            nh_desc.mem_write(tgt, addr, bytes(data))

    def alloc(self, nbytes, align=64, offset=0):
        """Address of ``nbytes`` fresh bytes; ``offset`` misaligns the start."""
        addr = -(-self._data_next // align) * align + offset
        self._data_next = addr + int(nbytes)
        if self._data_next > self.mem_size:
            raise MemoryError("test data exceeds the memory model")
        return addr

    def put(self, data, align=64, offset=0):
        """Allocate and fill; return the address."""
        data = bytes(np.ascontiguousarray(data).tobytes() if hasattr(data, "tobytes") else data)
        addr = self.alloc(len(data), align, offset)
        self.write(addr, data)
        return addr

    def rec_alloc(self):
        addr = self._rec_next
        self._rec_next += nh_desc.REC_BYTES
        return addr

    # ------------------------------------------------------------ jobs
    def job(self, job_id, body, deadline=0, irq=True, ring=0, rec_addr=None):
        """Descriptors of one job: JOB_BEGIN, ``body``, JOB_END with a fresh
        completion-record slot. Returns (descriptors, record address)."""
        if rec_addr is None:
            rec_addr = self.rec_alloc()
        descs = [nh_desc.job_begin(job_id, deadline)]
        descs += list(body)
        descs.append(nh_desc.job_end(job_id, rec_addr, irq=irq))
        self.records.append((rec_addr, job_id, ring))
        return descs, rec_addr

    def push(self, ring, descs):
        """Write descriptors into ring ``ring``; return the new producer index."""
        return self.rings[ring].push(self, descs)

    def rec_addrs(self):
        return [addr for addr, _, _ in self.records]
