"""Base class of the floating-point compute-path tests."""

import numpy as np

from env.nh_array_test import NhArrayTest
from model import nh_desc as D


class NhFpTest(NhArrayTest):
    """NhArrayTest with a runner for ``NhFpArrayCase`` jobs: every record,
    the whole memory image against the model (bit for bit), and each stored
    result against float64 NumPy and onnxruntime within the bound of the
    specified accumulation order and roundings."""

    async def run_fp_cases(self, cases, first_job=1, ring=0, onnx=True, no_fault=True):
        jobs = await self.run_case_jobs(cases, first_job, ring, self.place_case)
        for job, rec, case in jobs:
            self.check_fp_case(job, case, onnx)
        if no_fault:
            self.sb.expect(len(self.env.irq.rises("irq_fault")) == 0, "irq_fault rose")
        return len(jobs)

    def check_fp_case(self, job, case, onnx=True):
        nbytes = case.m_rows * case.out_width()
        raw = self.mem.read_bytes(case.c_mem, nbytes)
        bad = case.check_output(raw)
        self.sb.expect(bad == 0, f"job {job}: {bad} results outside the float64 bound "
                       f"({case.describe()})")
        if bad:
            self.log_bad_elements(job, case, raw)
        if onnx:
            bad = case.check_output(raw, onnx=True)
            self.sb.expect(bad == 0, f"job {job}: {bad} results outside the bound against "
                           "onnxruntime")

    def log_bad_elements(self, job, case, raw, limit=8):
        """Log the first results outside the bound: position, device, model
        and float64 values (diagnosis only)."""
        got = case.decode_output(raw)
        want = case.decode_output(bytes(self.model.mem[case.c_mem:case.c_mem + len(raw)]))
        v, bound = case.reference()
        lo, hi = case.expected_range(v, bound)
        bad = np.argwhere((got < lo) | (got > hi))
        for m, n in bad[:limit]:
            self.logger.error(f"job {job}: row {m} column {n}: device {got[m, n]!r}, model "
                              f"{want[m, n]!r}, float64 {v[m, n]!r} +- {bound[m, n]:.3g}")
