"""Descriptor builder of the command processor testbench: every engine
descriptor carries a unique number in a field that the command processor
passes through and the reference model accepts, so that the scoreboard can
tell commands apart on the engine ports. Descriptors are built with the
model's encoders (nh_desc)."""

from model import nh_desc as D

DMA_MEM = 0x80000  # memory the DMA descriptors read (model only)


class CpProgram:
    """``uid`` numbers grow from 1."""

    def __init__(self):
        self.next_uid = 1

    def _uid(self):
        uid = self.next_uid
        self.next_uid += 1
        return uid

    def dma(self, job, chan, **hdr):
        """DMA read of 8 bytes; its MEM row stride (unused with one row)
        holds the uid."""
        uid = self._uid()
        return uid, D.dma(job, chan, D.DIR_RD, DMA_MEM + 64 * (uid % 256), 8 * (uid % 64), 8,
                          mem_rs=uid, **hdr)

    def matmul(self, job, **hdr):
        """1x1x1 MATMUL; its A stride (unused with one row) holds the uid."""
        uid = self._uid()
        return uid, D.matmul(job, 0, 0, 0x800 + 8 * (uid % 64), 0x400, 1, 1, 1, 8 * uid, 8, 8,
                             **hdr)

    def vec(self, job, opcode=D.OP_VEC, **hdr):
        """VEC or FTAB_LOAD; word 2 holds the uid (the command processor does
        not read VECTOR bodies)."""
        uid = self._uid()
        words = D.words_of(D.opcode_only(opcode, job, **hdr))
        words[2] = uid
        return uid, D.raw(words)

    def engine_cmd(self, job, eng, **hdr):
        if eng < 4:
            return self.dma(job, eng, **hdr)
        if eng == D.DEFS["NH_ENG_ARRAY"]:
            return self.matmul(job, **hdr)
        if eng == D.DEFS["NH_ENG_VECTOR"]:
            return self.vec(job, **hdr)
        raise ValueError(f"no builder for engine {eng}")

    def ctrl(self, desc):
        return self._uid(), desc
