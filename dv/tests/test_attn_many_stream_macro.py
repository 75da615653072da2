"""MANY (prefill) ATTN with KV_STREAM in the macrocell beyond the resident
bound, against the model: 16 heads of dimension 32, a keep list of 400 of
440 tokens, KL_HEADS keeping two heads, 8 queries (a partial block) at
list positions 377 to 384 with the causal mask, BF16 output, stressed
memory.

The resident MANY work area of these 400 kept tokens (its K and V regions
count all 16 heads) is larger than the whole scratchpad, the streamed one
fits. The block reads the positions [0, 385) of each kept head in 13
chunks of 32, the last step of each pass merging chunks 11 and 12 (the
causal merge: chunk 12 starts after the block's first query). O (every
query row, the pruned heads' bytes keep their fill) is copied to memory
and the whole memory image is compared with the model bit for bit; the K
and V read bytes and bursts match the attention sequencer page's traffic
formula. Prints one line "STREAM MACRO" with the command's cycles (issue
to completion on the engine ports) and read bytes. A block of more
queries than ARRAY_COLS is test_attn_many_stream_macro_cols's.
"""

import pyuvm

from env.nh_attn_stream_macro_test import NhAttnStreamMacroTest

CONFIG = "macrocell"
TIMEOUT_S = 1800
SEED_ATTN_MANY_STREAM_MACRO = 0x9F12


@pyuvm.test()
class TestAttnManyStreamMacro(NhAttnStreamMacroTest):
    """MANY attention with KV_STREAM: 400 kept tokens, two kept heads,
    beyond the resident bound."""

    SEED = SEED_ATTN_MANY_STREAM_MACRO
    QUERIES = 8
    Q_POS0 = 377
