"""MANY (prefill) ATTN with KV_STREAM in the macrocell beyond the resident
bound with a block of more queries than ARRAY_COLS, against the model:
the command of test_attn_many_stream_macro (16 heads of dimension 32, a
keep list of 400 of 440 tokens, KL_HEADS keeping two heads, CAUSAL, BF16
output, stressed memory) with 24 queries at list positions 183 to 206.

24 queries make one partial block of more columns than the array has: the
QK^T of a chunk has two column tiles, the grouped PV two column blocks
(16 and 8 queries), and the passes two row groups (16 and 8 rows). The
block reads the positions [0, 207) of each kept head in 7 chunks of 32,
the last step of each pass merging chunks 5 and 6 (the causal merge). O
(every query row) against the model bit for bit, the (query, head) rows
that differ named in the log; the K and V read bytes and bursts against
the attention sequencer page's traffic formula; "STREAM MACRO" printed.
"""

import pyuvm

from env.nh_attn_stream_macro_test import NhAttnStreamMacroTest

CONFIG = "macrocell"
TIMEOUT_S = 1800
# The operands of test_attn_many_stream_macro (the same seed).
SEED_ATTN_MANY_STREAM_MACRO = 0x9F12


@pyuvm.test()
class TestAttnManyStreamMacroCols(NhAttnStreamMacroTest):
    """MANY attention with KV_STREAM: a block of 24 queries (above
    ARRAY_COLS), 400 kept tokens, two kept heads."""

    SEED = SEED_ATTN_MANY_STREAM_MACRO
    QUERIES = 24
    Q_POS0 = 183
