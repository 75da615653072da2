"""Memory-image and fault-record scoreboard."""

import numpy as np
import pyuvm

from model import nh_desc


class NhScoreboard(pyuvm.uvm_component):
    """Compares the DUT's memory image with the model's byte for byte.

    Masked out of the comparison, by the model's determinacy mask: bytes 8..15
    (the cycle count) of every completion record, and the bytes the model
    reports as not determined after an abort or a failed burst. Register
    snapshots (fault record, ring indices and states, interrupt status) are
    compared field by field.
    Mismatches are collected; ``check_phase`` fails the test if there are any.
    """

    MAX_REPORT = 16

    def __init__(self, name, parent):
        super().__init__(name, parent)
        self.errors = []
        self.checks = 0

    def error(self, text):
        self.errors.append(text)
        self.logger.error(text)

    def compare_memory(self, dut_img, model_img, care=None, what="memory"):
        """Compare two uint8 images where ``care`` (boolean, the model's
        determinacy mask) is True; return the number of differing bytes."""
        dut = np.asarray(dut_img, dtype=np.uint8)
        ref = np.asarray(model_img, dtype=np.uint8)
        size = min(dut.size, ref.size)
        diff = dut[:size] != ref[:size]
        if care is not None:
            diff &= np.asarray(care, dtype=bool)[:size]
        bad = np.flatnonzero(diff)
        self.checks += 1
        if bad.size:
            self.error(f"{what}: {bad.size} bytes differ from the model")
            for addr in bad[:self.MAX_REPORT]:
                self.error(f"  {what}[0x{int(addr):08x}] dut 0x{int(dut[addr]):02x} "
                           f"model 0x{int(ref[addr]):02x}")
        return int(bad.size)

    def compare_record(self, dut_bytes, job, status, what="completion record"):
        """Check job id and status of one completion record."""
        self.checks += 1
        rec = bytes(dut_bytes)
        got_job = int.from_bytes(rec[0:4], "little")
        got_st = int.from_bytes(rec[4:8], "little")
        if got_job != job or got_st != status:
            self.error(f"{what}: job {got_job} status {got_st}, expected job {job} "
                       f"status {status} ({nh_desc.STATUS_NAMES.get(status, status)})")
            return False
        return True

    def compare_fields(self, got, expected, what):
        """Compare two dicts of register fields; keys of ``expected`` only."""
        self.checks += 1
        ok = True
        for key, exp in expected.items():
            val = got.get(key)
            if val != exp:
                self.error(f"{what}: {key} = {val!r}, expected {exp!r}")
                ok = False
        return ok

    def expect(self, cond, text):
        """A single check; ``text`` is the failure message."""
        self.checks += 1
        if not cond:
            self.error(text)
        return bool(cond)

    def check_phase(self):
        if self.errors:
            raise AssertionError(
                f"scoreboard: {len(self.errors)} errors; first: {self.errors[0]}")
        if self.checks == 0:
            raise AssertionError("scoreboard: the test checked nothing")
