"""Monitor of the attention sequencer's MANY sub-commands on the ARRAY and
VECTOR engine ports of nh_npu_top."""

import cocotb
from cocotb.triggers import FallingEdge

from model import nh_desc as D


def subcmd_kind(engine, words):
    """Kind of a sub-command of MANY (attention sequencer page, "Many
    queries (prefill)"): 'qk' (the plain MATMUL with C_TRANS), 'pv' (the
    plain MATMUL with B_KMAJOR and FP_PATH), 'la' (the grouped MATMUL of the
    low plane), 'gpv' (the grouped MATMUL with A_GKMAJOR: the PV of a
    refetched row, or of a chunk with KV_STREAM), 'imp' (VEC ATT_IMP), or
    None."""
    g = D.get_field
    if engine == D.ENG_ARRAY and g(words, 0, D.HDR_OPCODE) == D.OP_MATMUL:
        grouped = g(words, D.AR_MODE_WORD, D.AR_GROUPED)
        if not grouped and g(words, D.AR_MODE_WORD, D.AR_C_TRANS):
            return "qk"
        if (not grouped and g(words, D.AR_MODE_WORD, D.AR_FP_PATH)
                and g(words, D.AR_FLAGS_WORD, D.AR_B_KMAJOR)):
            return "pv"
        if grouped and g(words, D.AR_MODE_WORD, D.AR_A_PLANE) == D.A_PLANE_LO:
            return "la"
        if grouped and g(words, D.AR_MODE_WORD, D.AR_A_GKMAJOR):
            return "gpv"
    if engine == D.ENG_VECTOR and g(words, 0, D.HDR_OPCODE) == D.OP_VEC:
        if g(words, D.VEC_CTRL_WORD, D.VEC_OP) == D.VOP_ATT_IMP:
            return "imp"
    return None


class NhAttnSubcmdMonitor:
    """Records the cycle of every MANY sub-command taken by the ARRAY or
    VECTOR engine (``takes``: list of (cycle, kind)), sampled on the falling
    edge like NhEngineMonitor."""

    ENGINES = (D.ENG_ARRAY, D.ENG_VECTOR)

    def __init__(self, dut, clocks):
        self.top = dut.u_top
        self.dut = dut
        self.clocks = clocks
        self.takes = []
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def first(self, kind, after=0):
        """Cycle of the first ``kind`` taken after cycle ``after``, or None."""
        return next((c for c, k in self.takes if k == kind and c > after), None)

    async def _run(self):
        edge = FallingEdge(self.dut.clk)
        while True:
            await edge
            if self.clocks.in_reset:
                continue
            taken = int(self.top.eng_cmd_valid.value) & int(self.top.eng_cmd_ready.value)
            for e in self.ENGINES:
                if taken >> e & 1:
                    desc = int(self.top.eng_cmd_desc.value) >> (512 * e)
                    words = [(desc >> (32 * i)) & 0xFFFFFFFF for i in range(D.DESC_WORDS)]
                    kind = subcmd_kind(e, words)
                    if kind is not None:
                        self.takes.append((self.clocks.cycle - 1, kind))
