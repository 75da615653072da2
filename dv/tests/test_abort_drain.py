"""Software abort in the middle of a tile's drain, under drain back-pressure.

Each round loads the operands of a MATMUL with many small tiles (short K,
INT32 output, so the accumulator drains a tile every few cycles and the
vector unit needs several store slots per vector) in one job, then runs a
second job with the MATMUL, its result store and DMA traffic on three
channels into another scratchpad region. SPAD_PRIO gives the DMA the highest
and the vector unit the lowest scratchpad priority, so the DMA's writes take
banks from the vector stores and back-pressure reaches the drain at random
points. CTRL.abort comes at a random point of the command's k-steps and drain.

A monitor of the drain interface between the accumulator and the vector
unit (``dr_valid``, ``dr_ready``, ``dr_last``) records whether the abort
reached the vector unit between the first and the last vector of a tile;
the test fails unless that happened in at least one round, so the stimulus
is known to cover an abort during a multi-row drain. Per round, against the
model and the abort rule of the architecture: SW_ABORT capture with the
job id, FLT_STATUS, irq_fault, ring 0 halted with RING_CONS = RING_PROD, no
completion record, no vector-unit scratchpad write and no AXI write of the
result after the abort point, STATUS idle. After RING_CTRL.restart a clean
MATMUL of another shape (the drain's row walk must start again at row 0)
matches the model and onnxruntime.
"""

import pyuvm

from env.nh_abort_drain import NhAbortDrainTest

CONFIGS = ("smallcell", "macrocell")
SEED_ABORT_DRAIN = 0xAD8A


@pyuvm.test()
class TestAbortDrain(NhAbortDrainTest):
    """CTRL.abort during a multi-row drain, then a clean MATMUL."""

    SEED = SEED_ABORT_DRAIN
