Operand sequencer (``rtl/opseq``)
=================================

The operand sequencer is the ARRAY engine's issue port. It accepts MATMUL,
CONV and DWCONV descriptors (:doc:`../descriptors`, "ARRAY: MATMUL, CONV, DWCONV"), checks them,
walks the output tiles and the k-steps of each tile, fetches the A and B
operands through the OPA and OPB scratchpad lanes, subtracts the zero points
and skews the operands into the MAC array (:doc:`array`). It pushes one tile
information entry per tile to the vector unit and holds one credit per
accumulator bank (:doc:`accum`). The command's completion is issued by the
vector unit (:doc:`../interfaces`, "Engine issue ports").

Blocks
------

================== ============================================================
Module             Function
================== ============================================================
nh_opseq           Top: the command intake, datapath and tile information
                   instances, issue port status (``quiesced``,
                   ``progress``), the scratchpad write fields tied to zero.
nh_opseq_intake    Command intake: the command (``nh_opseq_cmd``) and
                   keep-list header (``nh_opseq_klhdr``) instances and the
                   sharing of OPA lane 0 between the header read and the A
                   side.
nh_opseq_datapath  Tile walk and operand path: the tile loop, the k-step
                   loop and the operand path instances, the tile order
                   FIFO (section "Tile information").
nh_opseq_cmd       Command intake: descriptor checks, command state, the
                   registered command fields, the stride products.
nh_opseq_smul      Sequential shift-and-add multiplier (one adder) for the
                   command's stride products; five instances in nh_opseq_cmd,
                   two in nh_opseq_klhdr.
nh_opseq_klhdr     Keep-list header read (KL_TOKENS) on OPA lane 0 during
                   setup, COUNT against the output row count.
nh_opseq_tile      Tile loop (column blocks outer, row tiles inner) and line
                   walker: writes the A and B line base tables of a tile.
nh_opseq_kloop     k-step loop: one group descriptor (up to eight k-steps) per
                   cycle to the A side, the B side and the emitter.
nh_opseq_operands  Operand path: the two operand sides and the emitter, with
                   the pacing between the sides.
nh_opseq_pace      Slot pacing of the two operand sides: together, or the B
                   side one group ahead (section "Operand sides, lanes and
                   the corner-turn register").
nh_opseq_fetch     One operand side (two instances): slot issue over the
                   lanes, latency tracking, response queues, loader and the
                   double-buffered corner-turn register.
nh_opseq_zp        B zero points of each column block on the last OPB lane
                   (the parameter lane), read in banks the operand lanes
                   leave free, into the next-block zero-point register.
nh_opseq_emit      Group queue of the emitter, k-step sequencing, bank
                   credits, masks, zero-point subtraction, the FP8 widening
                   and the edge skew instance.
nh_opseq_skew      Edge skew of the emitter: the row and column delay
                   lines (``nh_delay_line`` of :doc:`common`, one per row
                   and per column) and the shared chain of k-step flags
                   (section "Emitter, zero points and skew").
nh_opseq_widen     FP8 (E4M3 or E5M2) to BF16 widening of one byte; one
                   instance per array row and per array column in
                   nh_opseq_emit (section "FP8").
nh_opseq_csum      Operand side of the checksum unit: per k-step the product
                   of the A and B operand sums, per tile their sum, the FIFO
                   of expected sums and the compare with the drained sums
                   (``nh_csum_tree`` of :doc:`accum` for the operand sums).
nh_opseq_ti        Tile information FIFO and hold register, poison tracking,
                   descriptor, poison and checksum fault events.
================== ============================================================

Parameters
----------

``ARRAY_ROWS`` and ``ARRAY_COLS`` (powers of two, at least 4), ``VEC_LANES``
(a multiple of ``ARRAY_COLS`` whose ratio divides ``ARRAY_ROWS``),
``SPAD_KB`` and ``SPAD_BANKS`` (powers of two; the banks give the bank
mapping that the parameter lane avoids), ``OPA_LANES = max(1, ARRAY_ROWS/8)``
and ``OPB_LANES = max(1, ARRAY_COLS/8) + 1``: the B operand lanes and one
parameter lane (3 in macrocell, 2 in smallcell). Any other combination stops
elaboration. Byte addresses are ``SPAD_BADDR_W`` bits wide; descriptor
addresses and strides are taken modulo the scratchpad size (the bits above
are ignored, as scratchpad addresses of the DMA wrap).

Ports
-----

The issue port, the OPA and OPB client ports, the fault event port and the
``ti_*`` tile information port are those of :doc:`../interfaces`. The
sequencer uses ``cmd_desc`` only; ``cmd_tag`` is not needed because the
vector unit completes ARRAY commands in order. The unit reads only:
``*_req_write``, ``*_req_wdata`` and ``*_req_wmask`` are zero.

Toward the array and the drain (internal to the compute path):

================ =============== ==============================================
Signal           Width           Meaning
================ =============== ==============================================
arr_a            ROWS*9          A operand of row r (9-bit signed, zero point
                                 subtracted), skewed by r cycles
arr_a_valid      ROWS            row r holds a valid A operand
arr_k_valid      ROWS            a k-step passes row r's edge (skewed flags)
arr_k_first      ROWS            first k-step of a tile: start a new sum
arr_k_last       ROWS            last k-step of a tile
arr_k_bank       ROWS            accumulator bank of the tile
arr_k_fp         ROWS            BF16 byte step (BF16 and FP8 commands)
arr_k_hi         ROWS            BF16: high byte; INT4: the tile has an upper
                                 half (section "INT4 weights")
arr_k_i4         ROWS            INT4 k-step: B holds two 5-bit weights
arr_b            COLS*10         B operand of column c, skewed by c cycles
                                 (INT8, BF16: bits 8:0; INT4: ``{w1, w0}``)
arr_b_valid      COLS            column c holds a valid B operand
credit_ret       1               pulse from nh_accum: one bank drained
dr_sum_valid     1               pulse from nh_accum: a drained tile's sum
dr_sum           32              that sum modulo 2^32 (tiles in order)
================ =============== ==============================================

OPB lanes ``0 .. OPB_LANES-2`` carry the B operand reads; lane
``OPB_LANES-1`` carries the zero-point reads (section "Zero-point lane").

Command flow
------------

1. Acceptance: ``cmd_ready`` is high in the idle state without abort. The
   descriptor is checked in the acceptance cycle (combinational on
   ``cmd_desc``) and the fields used later are registered.
2. Illegal descriptor: one tile information entry with ``ti_desc_err`` and
   ``ti_last`` (no tile follows) and an ``NH_FLT_DESC`` event whose info
   field is a bit vector of the failed checks:

   === ===========================================================================
   Bit Check
   === ===========================================================================
   0   opcode is not MATMUL, CONV or DWCONV
   1   A, B, C or P address, A, B or C stride, or (CONV/DWCONV) image stride
       not a multiple of 8; GROUPED MATMUL: A_GSTRIDE (A_GKMAJOR), or ACC or
       ACC_STRIDE (ACC_C), not a multiple of 8
   2   CONV/DWCONV: C_PITCH not a multiple of 8, or below C
   3   a zero N or K/C; MATMUL: zero M; CONV/DWCONV: zero BATCH, OH, OW, KH, KW,
       SH, SW, DH or DW
   4   IN_FMT is none of INT8, BF16, INT4, FP8 E4M3 and FP8 E5M2; or BF16
       or FP8 with a nonzero A_ZP, A_SIGNED or B_SIGNED, or with K (MATMUL)
       or C (CONV, DWCONV) above 32767; or BF16 or FP8 with a nonzero B zero
       point in a parameter record (found when a column block's records are
       read, in the run; the event and the entry follow the earlier blocks'
       tiles, section "BF16")
   5   SPARSE set
   6   OUT_F8 (header ``w1`` bit 7) with OUT_FMT 2 or 3 (the reserved
       combinations of :doc:`../descriptors`, "FP8 outputs"); without OUT_F8
       every OUT_FMT code is defined (BF16 and FP32 outputs take the vector
       unit's floating-point output path)
   7   DWCONV with N different from C
   8   a reserved field is nonzero (CONV/DWCONV word 13 bits 31:24; MATMUL
       mode word bits 15:9, or A_PLANE 3), or a keep-list flag combination is
       illegal (section "Keep list and head mask"), or INT4 with HM_N and a
       HEAD_N that is not a multiple of ``2*ARRAY_COLS``
   9   keep list: ``COUNT`` above the output row count (found in setup, after
       the header read; the event follows setup, not acceptance)
   10  MATMUL mode word: A_PLANE nonzero with a nonzero A_ZP, A_KMAJOR or
       IN_FMT BF16 or FP8; GROUPED with GROUP_K zero, A_KMAJOR, IN_FMT BF16
       or FP8, HM_N or HM_K; GROUP_K nonzero without GROUPED (section "Grouped MATMUL,
       nibble-plane A, transposed output"); A_GKMAJOR, B_GSTRIDE or ACC_C
       without GROUPED; IMP_HEAD without GROUPED with word 14 bits 31:8
       nonzero, HM_N, HM_K or IN_FMT INT4; a nonzero A_GSTRIDE without A_GKMAJOR;
       A_GKMAJOR with A_PLANE nonzero; ACC_C with IN_FMT BF16 or FP8 (section
       "Attention extensions of the grouped MATMUL"); IN_FMT INT4 with
       GROUPED or a nonzero A_PLANE (section "INT4 weights")
   11  GROUPED: K different from ``N*GROUP_K`` (a shift-and-add product in
       setup; the event follows setup, as for bit 9)
   === ===========================================================================

   A_KMAJOR of a CONV or DWCONV and B_KMAJOR of a DWCONV are unused fields
   and ignored.
3. Setup: the products ``SH*A_stride``, ``SW*C_PITCH``, ``DH*A_stride``,
   ``DW*C_PITCH`` and ``C_PITCH*B_stride`` are formed by five shift-and-add
   units in at most 16 cycles. Nothing in the address path multiplies or
   divides; every other step is a register that walks a stride.
4. Run: tile loop, k-step loop, both operand sides and the emitter run
   concurrently (sections below). The command is done when the last tile
   information entry has been pushed; it is pushed when every read of the
   command has returned and every group has been emitted. The next command
   is accepted in the following cycle, so the operand pipeline of one
   command is not overlapped with the next (about 60 cycles per command;
   see "Limitations").

Keep list and head mask
-----------------------

An ARRAY command with ``KL_EN`` and ``KL_TOKENS`` or ``KL_HEADS`` (header
word 1) reads keep-list slot ``KL_SLOT`` at scratchpad byte address
``kl_base + (KL_SLOT << kl_shift)`` (registers KL_BASE and KL_SHIFT,
sampled at acceptance; :doc:`../descriptors`, "Keep-list slots").

Checks at acceptance (check bit 8): ``KL_TOKENS`` or ``KL_HEADS`` without
``KL_EN``; ``KL_HEADS`` on CONV or DWCONV, or with none of ``HM_N``,
``HM_K`` and GROUPED; ``HM_N`` without ``KL_HEADS``, on CONV or DWCONV, or with
``HEAD_N`` zero or not a multiple of ``ARRAY_COLS``; ``HM_K`` without
``KL_HEADS``, on CONV or DWCONV, or with ``HEAD_K`` (word 14 bits 31:16)
zero or not a multiple of 8. ``KL_EN`` alone names the slot for the
command processor's ordering only and reads nothing; a MATMUL, CONV or
DWCONV with ``KL_EN`` is legal.

Header read (``nh_opseq_klhdr``). During setup, before any operand read,
the sequencer reads word 0 of the slot (``COUNT`` bytes 0..1) on OPA lane 0:
no operand read of the command exists then (commands do not overlap), the
request is held until granted, and the response, recognized by its fixed
latency (``NH_SPAD_RD_LAT`` after the grant), is not passed to the A side.
Setup ends when both the stride products and the header check are done
(MATMUL: the cycle after the response; CONV/DWCONV: after two 16-bit
shift-and-add products ``OH*OW`` and ``(OH*OW)*BATCH``, at most about 34
cycles after acceptance; a product ``OH*OW`` above 65535 exceeds every
``COUNT``). Then:

* with ``HM_N``: 16 more setup cycles build the mask of kept heads ``h <
  16`` that hold output columns (``h*HEAD_N < N``, by accumulating
  ``HEAD_N``); heads at or above 16 are kept, so the columns past
  ``16*HEAD_N`` (when ``N`` exceeds it) are kept. This mask is the only head
  mask of the column walk: the tile loop, its last-block flag and the
  zero-point lane see no bit of a head without output columns, so such a
  HEAD_MASK bit changes nothing. With ``HM_K`` the same 16 cycles (both
  masks share them) build the mask of kept heads ``h < 16`` that hold K
  terms (``h*HEAD_K < K`` by accumulating the head length in k-loop units:
  ``HEAD_K`` for INT8, ``2*HEAD_K`` byte steps for BF16), and note whether
  ``K`` exceeds 16 heads (a kept tail);
* a poisoned header word: one ``NH_FLT_POISON`` event with the word's byte
  address (the command's poison event), and the command runs as the one
  tile of no row and no column below, whose entry carries ``ti_poison``, so
  it completes with POISON and writes nothing;
* ``COUNT`` above the output row count (MATMUL ``M``; CONV/DWCONV
  ``BATCH*OH*OW``): a descriptor error, ``NH_FLT_DESC`` with check bit 9 and
  the command's job, one tile information entry with ``ti_desc_err``;
* ``COUNT`` 0 (``KL_TOKENS``), or ``HM_N`` with no kept head that holds an
  output column (every head below 16 with columns pruned and ``N`` at most
  ``16*HEAD_N``): nothing is written and the command completes OK. It runs
  as one tile of no row and no column (``ti_rows`` 0, ``ti_cols`` 0,
  ``ti_last``) that starts no column block: the k loop pushes it as a zero
  group (see below), so neither operand side reads, the zero-point lane
  reads nothing, and the vector unit reads no parameter record and writes
  nothing. Besides the header word, such a command reads nothing;
* otherwise the output row count is ``COUNT``: the row walker counts output
  rows (``m``, in every mode) and stops after row ``COUNT - 1`` (MATMUL row
  ``m``, or the pixel ``(img, oy, ox)`` of row ``m`` in row-major order), so
  row ``m < COUNT`` is computed exactly as row ``m`` of the descriptor and
  the last row tile is masked like any edge tile.

Column head mask (MATMUL, ``KL_HEADS`` with ``HM_N``): the column block
``[n0, n0 + ARRAY_COLS)`` belongs to head ``n0 / HEAD_N``, found by counting
blocks per head (``HEAD_N`` is a multiple of ``ARRAY_COLS``, so a block never
straddles two heads). The tile loop and the zero-point lane take the setup
mask of kept heads with columns. The tile loop skips every block of a
pruned head (bit clear, head below 16): a skipped block costs one cycle
(state ST_SKIP: the B, parameter and C bases step by one block) and has no
tile, no B read, no tile information entry and no write; the zero-point
lane passes the same blocks without reading their parameter records, so the
vector unit's parameter reads and the zero points follow the computed
blocks only. The last kept block (no kept head with columns after it)
carries the command's last tile. With ``KL_TOKENS`` too, both apply.

K-range head mask (MATMUL, ``KL_HEADS`` with ``HM_K``): the k loop
(``nh_opseq_kloop``) walks a tile's K in groups of eight k-loop units
(eight INT8 k-steps, or eight BF16 byte steps, four elements). ``HEAD_K``
is a multiple of 8, so a head's range (``HEAD_K`` units for INT8,
``2*HEAD_K`` for BF16) is a whole number of groups and a group never
straddles two heads; the loop finds the head of each group by counting
units per head (no divide). A group of a pruned head (``HEAD_MASK`` bit
clear, head below 16) is walked as usual, so every A and B address (row-
and K-major, INT8 and BF16) advances past it, but it is offered to none of
the three group queues: neither side reads its A or B elements and the
emitter feeds nothing for it, so the checksum unit, which sums the fed
operands, stays consistent. A pruned group takes one k-loop cycle and needs
no queue room; the emitter spends eight cycles on each kept group, so the
loop runs ahead through the group queues and a pruned group costs an array
cycle only where the queues run dry (a tile whose first heads are pruned,
or a run of pruned groups longer than the queues' lead). The first kept
group carries the tile's first k-step; the last kept group (no kept head
with K terms after its head, from the setup mask) carries its last k-step
and ends the tile's walk, so the groups of pruned tail heads are not
walked at all.

A tile whose every K group is pruned (no kept head with K terms) pushes one
zero group to the emitter alone: one k-step (BF16: two byte steps, one
element) with no operand valid, carrying the first and last flags. The
emitter waits for no operand side for it and releases none; the array's
first k-step without operands starts the sum at zero (BF16: +0), so every
output of the tile is the zero sum followed by the usual bias,
requantization or conversion, and the tile's expected checksum is zero.
Its tile still has line tables written by the tile loop, but no side reads
them: the k loop releases both table halves of the tile when it pushes the
zero group, so the next tile walk is not held. The A and B sides read
nothing for such a command; the parameter records are read as for any
command.

Of the suite, only the MATMUL keep-list test runs the K-range head mask
(smallcell, INT8, row-major A and B, a pruned head between kept ones, with
and without the column head mask). BF16, K-major layouts, a pruned first
or last head, a tile with every K group pruned and K beyond 16 heads are
not run by any test of the suite.

Abort during setup drops the header read; a response still in flight is
recognized by its time and dropped, and ``quiesced`` waits for it.

Tile loop and line tables
-------------------------

Output tiles are ``ARRAY_ROWS`` output rows (M: MATMUL rows, CONV/DWCONV
output pixels ``(img, oy, ox)`` in row-major order) by ``ARRAY_COLS``
output channels. Column blocks ``n0 = 0, COLS, ...`` are the outer loop and
row tiles the inner loop, so the B zero points change once per block.

For each tile the walker writes, one line per cycle, the byte address of
each A line into the A table half ``t_sel`` and of each B line into the B
table half (both halves alternate per tile; a half is reused when both
operand sides have issued the last read of the tile that used it):

* MATMUL, A line r: ``A + (m0+r)*A_stride`` (the walker adds A_stride per row).
* CONV/DWCONV, A line r: the input pixel of output pixel ``m0+r``,
  ``A + img*image_stride + oy*SH*A_stride + ox*SW*C_PITCH``. The walker keeps
  the pixel, output-row and image addresses: ``ox+1`` adds ``SW*C_PITCH``;
  the wrap of ``ox`` adds ``SH*A_stride`` to the output-row address; the wrap
  of ``oy`` adds ``image_stride`` to the image address. One add per step.
* B line n (K-contiguous B): ``B + (n0+n)*B_stride``, B_stride added per line.
* The output address of the tile: ``C + m0*C_stride`` (C_stride added per
  row) plus ``n0`` (INT8) or ``4*n0`` (INT32); the parameter address
  ``P + 16*n0``.

Rows past the last output row (``M`` or ``BATCH*OH*OW``) are not written and
the tile's ``ti_rows`` counts the written rows; ``ti_cols`` is
``min(ARRAY_COLS, N - n0)``. The walk takes ``max(ARRAY_ROWS, ARRAY_COLS)``
cycles and overlaps the previous tile.

k-step loop and address formulas
--------------------------------

A group is up to eight consecutive k-steps that one 64-bit word per line
covers. The loop emits one group per cycle (when the A, B and emitter group
queues all have room) with its offset ``goff`` on each side, its length
``len``, its first byte ``sb`` inside the words and its flags.

MATMUL (k = 0..K-1): groups ``k0 = 0, 8, ...``, ``len = min(8, K-k0)``.

============ ================================ ===================================
Side         Kind                             Address of a word
============ ================================ ===================================
A [M][K]     ROW: one word per line           ``Aline[r] + k0``
A [K][M]     COL: per k-step, ROWS/8 words    ``A + m0 + (k0+i)*A_stride + 8w``
B [N][K]     ROW                              ``Bline[n] + k0``
B [K][N]     COL                              ``B + n0 + (k0+i)*B_stride + 8w``
============ ================================ ===================================

CONV (k = (ky, kx, c)): groups ``(ky, kx, c0)`` with ``c0 = 0, 8, ... < C``,
``len = min(8, C-c0)``; channels at or above C are never emitted (masked).

============ ================================ ===================================
Side         Kind                             Address of a word
============ ================================ ===================================
A            ROW                              ``Aline[r] + ky*DH*A_stride +
                                              kx*DW*C_PITCH + c0``
B [N][K]     ROW                              ``Bline[n] + (ky*KW+kx)*C_PITCH +
                                              c0``
B [K][N]     COL                              ``B + n0 + (ky*KW+kx)*C_PITCH*B_stride
                                              + (c0+i)*B_stride + 8w``
============ ================================ ===================================

DWCONV (grouped mode): groups ``(ky, kx, c0)`` with c0 walking the tile's
channels ``n0, n0+8, ... < min(N, n0+COLS)`` (steps of ``min(8, COLS)``),
``len = min(8, COLS, N - c0)``, ``sb = c0 mod 8``:

============ ================================ ===================================
Side         Kind                             Address of a word
============ ================================ ===================================
A            ROW                              ``Aline[r] + ky*DH*A_stride +
                                              kx*DW*C_PITCH + (c0 & ~7)``
B            BCAST: one word, all lines       ``B + (ky*KW+kx)*B_stride +
                                              (c0 & ~7)``
============ ================================ ===================================

k-step j of a DWCONV group feeds channel ``c0+j``: byte ``sb+j`` of every A
line, and B valid only on column ``c0+j-n0``, so one column accumulates per
k-step.

All offsets are walked: ``c0`` steps by 8 (K-major sides add ``8*stride``),
the kernel position adds ``DW*C_PITCH`` (A) and ``C_PITCH``,
``C_PITCH*B_stride`` or ``B_stride`` (B), and the wrap of ``kx`` adds
``DH*A_stride`` to the row's base.

The zero points of each column block come from the parameter lane (section
"Zero-point lane"): one read per column of word 1 of the parameter record
(``P + 16n + 8``); byte 1 of that word is ``zb(n)`` (record byte 9). Columns
at or above N are not read. The k-step loop marks the first tile of each
block, whose first k-step waits for them.

Operand sides, lanes and the corner-turn register
-------------------------------------------------

Each side (``nh_opseq_fetch``; A: ``ARRAY_ROWS`` lines on ``OPA_LANES``
lanes, B: ``ARRAY_COLS`` lines on the ``OPB_LANES - 1`` B operand lanes)
expands a group into slots. In one slot every lane issues one word read:

* ROW: ``LINES/LANES`` slots; slot s, lane l reads line ``l + LANES*s``
  (B side: ``l + LANES*s'`` with ``s' = {s[2], ~s[0], s[1]}``, see the bank
  schedule). Lines past ``ti_rows``/``ti_cols`` are not read.
* COL: ``len`` slots; slot i, lane l reads the word of lines ``8l..8l+7``
  for k-step i (for fewer than 8 lines, the word holding them).
* BCAST: one slot, lane 0.

Lanes of a side issue a slot together; a lane holds its request (address
stable) until granted, except that an abort and the early end of a command
(``drop``) withdraw requests that are not granted (the scratchpad allows
it), and the next slot waits for every lane. A slot issues
only if every lane has a free entry in its response queue
(``RSP_DEPTH = 16`` words per lane), counted from the slot's issue to the
loader taking the word, so no response can find the queue full. A
``NH_SPAD_RD_LAT`` register line per lane marks the cycle of each response
(the response of a read granted in cycle t is taken in cycle t +
NH_SPAD_RD_LAT); lines that are not read pass through it as empty entries so
the order per lane is kept.

Pacing (``nh_opseq_pace``): when both sides need a slot per k-step (MATMUL
and CONV with A and B both K-contiguous and eight slots per ROW group on
both sides, as in macrocell; or MATMUL with both sides K-major), a slot
issues on both sides in the same cycle. The two sides therefore keep a fixed
phase, which the bank schedule below relies on.

B lead: in a ROW group every lane reads the same word column ``g`` of its
lines, and with a row stride that is a multiple of 512 bytes (64 words) the
word address ``base + 64m + g`` puts row ``m`` in bank ``g[3:0] ^ {m[1:0],
g[5:4]}`` (for a base that is a multiple of 2 KiB): all rows of one column
fall in four banks, and the six reads of a slot (four A, two B) need at
least two cycles whatever the line order. So when both ROW sides are paced
and the A or the B stride is a multiple of 512 bytes (the BF16 form of the
matmul target: 256 elements of two bytes per row), the B side runs one group
ahead: B issues its first group alone, then slot ``s`` of B's group ``i+1``
issues with slot ``s`` of A's group ``i``, and A issues a group whose
successor is not queued on the B side (a command's last group) alone. Words
``g`` and ``g+1`` differ in bank bits 1:0 except where ``g[5:0] = 31`` and
``g[5:0] = 63`` (a carry into ``g[5:4]``), so only two of the 64 groups of a
512-byte row see a conflict in each slot. B's words of the group ahead wait
in its response queue (about 13 of the 16 entries per lane in steady state)
until the corner-turn halves swap. The lead costs one group of slots
(eight cycles) before a command's first k-step. A paced command with other
strides keeps the same-cycle pacing and the bank schedule of the INT8
target. Other combinations are not paced: in smallcell a ROW group
takes four slots for eight k-steps on each side, so each side takes its
grants on its own and a bank conflict between the sides delays one of them
by a cycle, which the unused half of the lane bandwidth absorbs (with pacing,
a conflict repeated in every slot would halve both sides' rate).

The loader takes the queue heads, one word per lane per cycle, into the load
half of the corner-turn register (``LINES x 8`` bytes, two halves): ROW
words fill a line, COL words fill byte i of eight lines (the corner turn of
K-major vectors), BCAST words fill every line. Each lane's queue head
passes one byte rotation that serves every kind: none for ROW and COL2
words, by the word's byte offset for COL words (byte ``i`` of the rotated
word is then the byte of the lane's line ``i``), and by ``offset - sb`` for
BCAST words; every line then takes fixed bytes of the rotated word (ROW and
BCAST byte ``y`` into column ``y``; COL its own byte into column ``e``; COL2
its byte pair into columns ``e`` and ``e + 1``). The load half is complete in
the cycle its last word is written; if the emitter releases the current half
in that cycle the halves swap at that edge, so consecutive groups and tiles
follow each other without a bubble.

The response queues, the group queues of both sides and of the emitter, the
tile information FIFO, the tile order FIFO and the expected-sum FIFO of the
checksum are ``nh_fifo_rf`` register files (one clock gate per entry, a
one-hot read select), with the ports and the timing of ``nh_fifo_flop``.
The push selects of the response queues and of the tile information FIFO
leave out the abort term: an abort empties those FIFOs at the same edge, so
nothing is pushed during an abort, and their clock-gate enables come from
registers alone.

Corner-turn timing (ROW group, eight slots): the eight reads of a lane are
granted in cycles t..t+7, return in t+5..t+12, are written by t+13 (one
cycle in the response queue), and the half becomes current at the release of
the previous group. While the current group's eight k-steps are emitted the
next group's eight words per lane are loaded, so each lane must deliver one
word per cycle: the A side reads ``ARRAY_ROWS/8`` words and the B side
``ARRAY_COLS/8`` words per cycle at full rate (all lanes busy).

Zero-point lane
---------------

``nh_opseq_zp`` reads the B zero points on the last OPB lane, so the B
operand lanes, which the B side uses in every cycle at peak rate in
macrocell, never carry them. It walks the command's column blocks in the
tile loop's order (``n0 = 0, COLS, ... < N``), starting with the tile loop,
and for each block issues one read per column (``min(COLS, N - n0)``
columns), walking the word address by two words (one 16-byte record) per
column; only the last block can be narrower, so the address runs on from
block to block. Each response writes byte 1 of its word into the
next-block zero-point register at the column's index, in the cycle it
arrives (no response queue: one read per column, no back-pressure). When
every column's word has arrived the set is full; the emitter copies it into
its current register with the block's first k-step (``zb_take``), and in
the next cycle the lane starts the next block's reads. The reads of block
j+1 therefore run while block j computes, independent of how far the k-step
loop runs ahead. The blocks of pruned heads (``HM_N``) are passed without a
read, and a command without output rows reads nothing. For a BF16 command
the zero points are not applied, but the lane checks them (section "BF16",
record check).

Bank rule: the parameter lane requests a read only in a cycle in which no
A or B operand lane of the sequencer requests the same bank (bank
``a[B-1:0] ^ a[2B-1:B]`` of each lane's registered word address, compared
in the request cycle). The OPB client has the OPA client's priority, so in
a shared bank the round-robin arbiter could grant the parameter read and
hold an operand slot back by a cycle, and with paced sides that is a cycle
without a k-step. A request that the rule withdraws was not granted, which
the scratchpad's client rules allow ("a request is not a promise"). Against
the bank schedule below, an operand slot of the matmul target reads six of
the sixteen banks and the set changes with every slot, so a zero-point word
finds a free bank within a cycle or two, and the 16 words of a block are in
place a few tens of cycles after the take, while a block of the target
computes for 2,048 cycles. Against the vector unit and the DMA (priority 2
by default) the parameter lane wins a shared bank, which delays such an
access by one cycle at most per zero-point word (16 per block).

The zero points of block j+1 are in place before its first k-step when
block j lasts longer than the lane's reads (a few tens of k-step cycles);
a shorter block's first k-step waits for them, and such tiles are limited by
the 32-cycle line walk anyway. The first block's reads start with the tile
loop and overlap the first group's load.

Emitter, zero points and skew
-----------------------------

``nh_opseq_emit`` holds the group queue of the emitter (four groups). When
both sides hold their current half and the head group is there, it emits the
group's k-steps, one per cycle, selecting byte column ``sb + j`` of both
halves. The first k-step of a tile additionally needs a bank credit and, for
a new column block, the block's zero points (which it then takes into the
current zero-point register). The last k-step of a tile needs room in the
tile information FIFO (the command's last entry goes to the hold register
instead). A k-step held back by either condition is a bubble at the array
edge; the array itself never waits. With the last k-step of a group it
releases both current halves.

Pipeline: E1 registers the selected bytes, the masks (rows below
``ti_rows``, columns below ``ti_cols``, DWCONV: only column ``c0+j-n0``) and
the flags (first, last, bank); E2 subtracts the zero points into 9-bit signed
operands, ``{s & a[7], a} - {s & A_ZP[7], A_ZP}`` and the same for B with
``zb(n)``, each difference exact (:doc:`../descriptors`, "Numerics"). Row r
is then delayed by r registers and column c by c registers
(``nh_opseq_skew``); the k-step flags follow the rows through one shared
register chain whose stage r drives row r. A k-step emitted in cycle t reaches row r at t+2+r and PE (r,c) at
t+3+r+c.

Banks alternate per tile from bank 0 after reset or abort; the emitter
starts with two credits, takes one at each tile start and gets one back with
each ``credit_ret``, so tile t+2 starts only after tile t has drained.

Tile information
----------------

Entries are pushed in tile order when a tile's last k-step is emitted, into
an ``nh_fifo_rf`` of four entries (the ``ti_*`` outputs come from its
entry registers through the one-hot read select). By then every operand word of the tile has been loaded into the
corner-turn register, so ``ti_poison`` of the entry covers every word the
tile consumed. From the last k-step to ``tile_done`` the k-step crosses E1,
E2, the skew and the array (about ``ARRAY_ROWS + ARRAY_COLS + 5`` cycles, 53
in macrocell), which covers the vector unit's parameter read of the tile in
macrocell (16 records, two words each, on four lanes; :doc:`vector`). In
smallcell (13 cycles against eight record words on one lane) the tile's
first vector can wait a few cycles in the drain FIFO for its parameters;
that wait is drain back-pressure, which never stalls the array but can
delay a later tile's start through its bank credit.

``ti_c_stride``, the format and clip fields and ``ti_job`` are the command's.
The command's last entry waits in a hold register until every read
of the command has returned and every group has been emitted, so a poisoned
operand anywhere in the command reaches the last entry's ``ti_poison``.

``ti_c_addr`` is ``C + m0*C_stride + n0*size`` (size 1 for INT8, 2 for
BF16, 4 for INT32 and FP32 outputs), or with C_TRANS ``C + n0*C_stride +
m0*size`` (``ti_c_trans`` set). ``ti_col_mask`` is the tile's kept-column
mask of a GROUPED MATMUL with a head mask or GROUP_SKIP, all ones otherwise
(zero on a descriptor-error entry). ``ti_acc_addr`` and ``ti_col0`` come
from the tile order FIFO, the other new fields (``ti_acc_en``,
``ti_acc_stride``, ``ti_fp_path``, ``ti_imp_head``) are the command's
(section "Attention extensions of the grouped MATMUL"). With
``ARRAY_COLS`` below 8 (smallcell) and INT8 output, ``n0`` is a multiple of
``ARRAY_COLS`` only, so ``ti_c_addr`` of a tile with ``n0 mod 8 = 4`` is 4 bytes
past a word boundary; in macrocell every ``ti_c_addr`` is a multiple of 8.

Poison
------

A response with ``rsp_poison`` (on either side, operand or zero-point word)
raises one ``NH_FLT_POISON`` event per command with the job and the byte
address of the first poisoned word, and sets ``ti_poison`` on every entry
pushed from the cycle the response arrives, including the command's last.
The word arrives before it can be loaded into the corner-turn register, and
a tile's entry is pushed with its last k-step, so the entry of the tile that
multiplies the word always carries the flag, whether the word belongs to the
group being loaded, to the prefetch of the next group across a buffer swap,
or to the first group of the next tile. An entry of an earlier tile that is
pushed after the arrival (the word was prefetched for a later tile) carries
it too. The vector unit writes no output row of a tile whose entry
has ``ti_poison`` and completes the command with POISON; the event's default
severity (abort) aborts the job (:doc:`../faults`). A poisoned sum therefore
never reaches the scratchpad, whatever the abort latency.

The event is raised in the cycle after the poisoned response arrives, also
when the job's abort (for example the scratchpad's SPAD_DBE event at its
default severity) reaches the unit in between; a response that arrives in
the abort's first cycle or later is dropped and raises nothing. The read is
outstanding until its response, so ``quiesced`` rises only after the event
has left the port.

Abort
-----

While ``abort_req`` is high: ``cmd_ready`` is low, no read is requested
(``*_req_valid`` low from the first cycle), every queue, table state, loop
and the emitter's E1/E2 stages are cleared, credits return to two and the
bank pointer to 0, and responses still in flight are dropped (their latency
tracking is kept). ``quiesced`` is high when no read is outstanding. K-steps
already in the skew registers drain into the array; the drain control waits
for them (:doc:`accum`). No tile information is pushed during the abort.

MACs per cycle
--------------

Peak rates with every lane granted in every cycle (macrocell 32 x 16,
smallcell 4 x 4). A group of ``len`` k-steps is emitted in ``len`` cycles
once both halves are current; the next group's load overlaps it, so a mode
runs at the emission rate when each side loads a group in at most ``len``
cycles, and otherwise at the rate of the slower side.

============================== ============= ============= ==========================
Mode                           macrocell     smallcell     Limit
============================== ============= ============= ==========================
MATMUL, A [M][K], B [N][K]     512           16            ROW on both sides: 8 slots
                                                           per group of 8, paced
MATMUL, A [M][K], B [K][N]     512           16            ROW A (8 slots), COL B
                                                           (``len`` slots), not paced
MATMUL, A [K][M], B [N][K]     512           16            COL A, ROW B, not paced
MATMUL, A [K][M], B [K][N]     512           16            COL on both sides (``len``
                                                           slots), paced
MATMUL, last group, K mod 8    512 x L / 8   16 x L / 8    a ROW side takes 8 slots
= L (ROW on a side)                                        for L k-steps
CONV, C a multiple of 8        512           16            as MATMUL with A [M][K]
CONV, last channel group of    512 x L / 8   16 x L / 8    A is ROW (8 slots for L
len L = C mod 8                                            k-steps)
DWCONV (grouped mode)          32            4             one column per k-step
                                                           (``ARRAY_ROWS`` MACs)
MATMUL GROUPED, GROUP_K a      32            4             as DWCONV; a group of
multiple of 8                                              ``len < 8`` runs at
                                                           ``len/8`` (macrocell)
MATMUL, A nibble plane         as INT8       as INT8       the A side reads each A
                                                           word for two groups
MATMUL GROUPED, A_GKMAJOR and  32            4             COL A (``len`` slots per
B_GSTRIDE, GROUP_K a multiple                              group), one column per
of 8 (the PV)                                              k-step
MATMUL GROUPED, B_GSTRIDE,     below 32      below 4       groups split at the ``k``
row-major A, GROUP_K not a                                 and the ``j`` word
multiple of 8                                              boundaries
INT4 MATMUL, CONV (any         1,024         32            as the INT8 row (two
layout), and their last                                    MACs per PE and k-step);
groups                                                     section "INT4 weights"
INT4 DWCONV                    32            4             as INT8 DWCONV
BF16 and FP8 MATMUL, CONV      256           8             two byte steps per
(any layout)                                               k-step; sections "BF16"
                                                           and "FP8" (short groups)
BF16 and FP8 DWCONV            16            2             one column per k-step, two
                                                           byte steps each
============================== ============= ============= ==========================

Per tile, the first k-step waits for a bank credit (tile t+2 after the drain
of tile t) and the first tile of a column block for its zero points, which
the parameter lane reads during the previous block (no wait once that block
is longer than the reads, section "Zero-point lane"). Each grant that a lane
does not get costs one cycle of its side, and of the other side when the two
are paced. Over the matmul target's k-steps (first to last) the array edge
carries a k-step in 99.6% of the cycles (see the cycle budget below).

Latency
-------

From acceptance: 1 cycle to the setup, at most 16 setup cycles, the first
walk (32 cycles in macrocell), then the first group's reads, NH_SPAD_RD_LAT,
one queue cycle and the eight-cycle load: the first k-step reaches row 0 of
the array edge 56 cycles after acceptance in the macrocell matmul target
(the figure of the module header and of the cycle budget below).

Bank schedule and cycle analysis of the matmul target
-----------------------------------------------------

Target (the requirements, "Targets"): macrocell, INT8 256x256x256, A [M][K]
and B [N][K] resident, INT8 output; at most 38,000 cycles from issue to
completion, 32,768 ideal (8 row tiles x 16 column blocks x 256 k-steps).

Placement assumed for the schedule: A and B at 2 KiB aligned byte addresses,
row strides of 256 bytes (the rows packed). Word address of row m, group g:
``a = A/8 + 32m + g``, so with ``A/8`` a multiple of 256 the bank
``a[3:0] ^ a[7:4]`` (:doc:`spad`, "Address mapping") is ``g[3:0] ^ {m[2:0],
g[4]}``. In slot s the A lanes read ``m = m0 + l + 4s`` (``m[2:0] = {s[0],
l[1:0]}``) and the B lanes ``n = n0 + l + 2s'`` (``n[2:0] = {~s[0], s[1],
l}``). A and B are paced, so they are at the same g and s: bit 2 of the A
rows is the complement of bit 2 of the B rows in every slot, and the six
reads of a slot fall in six different banks.

Banks of the eight slots of group g (bank ``x ^ g[3:0] ^ {000, g[4]}`` for
the entry x; lanes in order):

==== ===================== =========== ================================
Slot A lanes 0..3 (rows)   B lanes 0,1 Banks left to other clients
==== ===================== =========== ================================
0    0, 2, 4, 6            8, 10       the ten others
1    8, 10, 12, 14         0, 2        the ten others
2    0, 2, 4, 6            12, 14      the ten others
3    8, 10, 12, 14         4, 6        the ten others
4..7 as slots 0..3         as 0..3
==== ===================== =========== ================================

Every bank is read at most once per slot, so the six operand reads of a slot
are granted in the same cycle and each lane reads one word per cycle.
Counted over all 32 groups and 8 slots for every B - A offset modulo 2 KiB
(one extra cycle per bank read twice in a slot), the schedule is conflict
free when B - A is a multiple of 2 KiB (the target's placement: A at 0x00000,
B at 0x10000) and when it is an odd multiple of 128 bytes modulo 2 KiB; an
offset of exactly 1 KiB costs one extra cycle per slot. The
operand clients have the highest reset priority (OPA, OPB 3 against VEC and
DMA 2), so the vector unit's parameter reads and output stores use the other
ten banks of the cycle and never delay an operand read; they wait for a
cycle in which their bank is free, which with six of sixteen banks busy per
cycle comes within a few cycles. The zero-point words (16 parameter-record
words per column block, on the parameter lane) are read only in banks that
no operand lane requests in that cycle, so they never delay an operand read
either.

Cycle budget (macrocell, issue to completion):

============================================== ==========
Item                                           cycles
============================================== ==========
128 tiles x 32 groups x 8 k-steps, no bubble   32,768
(the zero points of blocks 1..15 are read on
the parameter lane during the previous block)
Acceptance to the first k-step at row 0        56
(setup, first walk, first group's load)
Last k-step at row 0 to the command's          75
completion (skew 31, array 15, drain of the
last tile, the vector unit's pipeline, the
store of the last rows and the completion)
Total                                          32,899
============================================== ==========

The tests check this budget's two claims: ``test_matmul_target`` runs the
target's command (A at 0x00000, B at 0x10000) and requires at most 38,000
cycles from issue to completion and on the ARRAY engine's busy-cycle
counter, printing both and the empty k-step cycles at the array edge;
``test_array_no_bubble_macro`` and ``test_array_block_switch_macro`` (and
their smallcell versions) require zero cycles without a k-step at row 0
between a command's first and last k-step, across group, tile and
column-block boundaries.

Timing
------

The sequencer is timed as one block with the smallcell parameters
(``make syn-block-opseq``, 40% port delays): 36,753 cells, 5,800 um2,
worst slack 163.7 ps on the combinational ``abort_req`` to
``csum_inj_taken`` path, register to register 582.4 ps (a clock-gate
enable latch of a group queue entry, against the latch's opening edge, no
time borrowed), input to register 636.5 ps, register to output 795.7 ps,
clock gating checks 1,189.5 ps. Before the area changes below: 51,716
cells, 6,980 um2, 149.5 ps (an earlier run of the same design gave 51,745
cells and 165.5 ps); before the attention extensions 45,851 cells and
88.0 ps (:doc:`../synthesis` lists the earlier runs). It is also timed
inside the whole configurations. By construction the stages with the most logic are
in ``nh_opseq_fetch``: the line-table multiplexer and the address add into
the request register, and the grant-to-slot-issue path of the paced sides,
which starts at the scratchpad's combinational grant.

With FP8 (same target, same machine, one run each): the design before FP8
gave 37,716 cells, 5,950 um2, worst slack +88.0 ps (in2out, the
``abort_req`` to ``csum_inj_taken`` path; in2reg 571.9, reg2out 421.8,
reg2reg 385.3, clock gating 1,189.5). The FP8 emitter alone gave 38,604
cells, 6,033 um2 and -6.7 ps on the same in2out path, which then ran
through the tile information's room check (``ti_ok``) and its INT4
upper-half test ``N - n0 > ARRAY_COLS`` (a 16-bit subtraction and compare on
the tile order FIFO's output). That test is now formed when the k loop takes
the tile and travels in the tile order FIFO as one bit (``ts_past``), the
change that the earlier runs named (:doc:`../synthesis`, "INT4 weights at
double rate"); the unit with FP8 and that change gives 38,499 cells,
6,020 um2, worst slack +94.2 ps (the same in2out path), in2reg 583.2,
reg2out 645.4, reg2reg 446.8 (from the emitter's group queue read select
into a clock-gate enable latch of the tile information FIFO), clock gating
1,189.5. The FP8 widening in E2 is not on a reported worst path. No
cycle of an INT8, INT4 or BF16 command changes with either change.

Area
----

The layout rule of the requirements is at most 40,000 cells per unit
(smallcell). ``make syn-block-opseq`` with FP8 gives 38,499 cells (37,716
before FP8, section "Timing"); with the hierarchy kept (``FLATTEN=0``, one
run) 42,289 cells, of them 68 in each of the eight ``nh_opseq_widen``
instances (544, with each instance's byte selects) and 2,447 in the
emitter's own logic (the hierarchy-kept run of the design before FP8 was
not repeated, so the emitter's own difference is not measured). The figures
that follow are of an earlier design. ``make syn-block-opseq`` (flattened,
as the layout flow synthesizes a unit) gives 36,753 cells; with the hierarchy kept
(``FLATTEN=0 make syn-block-opseq SYN_BUILD=<folder>``, one section per
module in ``<folder>/opseq/nh_opseq.v.stat``) 39,776, of them 16,811 in
the two operand sides (2,321 in each response queue), 3,593 in the command
intake, 3,691 in the tile loop, 3,541 in the k loop, 3,056 in the checksum,
2,832 in the keep-list header read, 2,485 in the emitter and 2,273 in the
tile information (:doc:`../synthesis`, "Operand sequencer area, second
attempt", has the module table before and after). Against 51,716 cells
(56,060 with the hierarchy kept) before:

* every FIFO of the unit is an ``nh_fifo_rf`` (section "Operand sides,
  lanes and the corner-turn register"): one clock gate per entry instead of
  a hold multiplexer per bit, and a one-hot read select; the two response
  queues (16 entries of 76 bits each) were 13,000 of the cells;
* the loader's single byte rotation per lane, which lets the COL and COL2
  lines take fixed bytes (about 1,000 cells per side; the old and new
  ``nh_opseq_fetch`` were proved equal by a formal equivalence check with
  the smallcell and macrocell parameters of both sides);
* 4-bit multipliers for the 4-bit stride and dilation factors of the setup
  products.

No request, response, operand, flag or tile information changes in any
cycle: the FIFOs have the timing of ``nh_fifo_flop``, and the loader writes
the same bytes. The macrocell's matmul targets (32,904 and 67,743 cycles)
were not run again; nothing in the request or operand timing changed.

Checksum
--------

``nh_opseq_csum`` is the operand side of the checksum unit (:doc:`accum`,
"Checksum", gives the identity and what it detects). Its taps are the E2
registers, where each k-step's 9-bit A column (ROWS values) and B row (COLS
values) are present once, with their valids and flags, before the skew:

* Two ``nh_csum_tree`` instances sum the valid A operands (masked rows as
  zero; 14 bits in macrocell, 11 in smallcell) and the valid B operands
  (13 and 11 bits) in two register stages each (up to three adder levels per
  stage in macrocell).
* One stage multiplies the two sums (14 x 13 bits signed, one multiplier),
  one stage adds the product into the tile's 32-bit sum (the first k-step
  restarts it, as in every PE).
* With the tile's last k-step the sum, the tile's output address (carried
  with that k-step through E1 and E2), its bank and the command's job enter
  a four-entry FIFO, four cycles after the cycle the k-step is in E2.
* Each ``dr_sum_valid`` from the drain pops the FIFO head and compares;
  a difference raises ``NH_FLT_CHECKSUM`` (info: bits 31:0 the tile's
  ``ti_c_addr``, bit 32 its bank) through ``nh_opseq_ti``, which sends a
  checksum event in a cycle without a descriptor or poison event (it waits
  in a pending register otherwise).

The drain of a command's last tile can overlap the next command, so the job
id travels with each FIFO entry. Abort clears the trees, the sum and the
FIFO.

Limitations
-----------

* One command at a time: the next command is accepted when the previous
  command's last group has been emitted and its reads have returned (about
  60 cycles of fill per command are not overlapped).
* Tiles of fewer than four groups (MATMUL ``K <= 24``; CONV
  ``KH*KW*ceil(C/8) < 4``) are limited by the 32-cycle line walk per tile in
  macrocell.
* A CONV channel group with fewer than eight channels takes the eight slot
  cycles of a full group on the A side.
* One NH_FLT_POISON event per command (the first poisoned word); later
  poisoned words of the same command are not reported separately.
* The bank schedule above is conflict free only for the stated placement;
  other placements, conv pixels and K-major operands see bank conflicts,
  each costing one cycle.
* The zero points of a column block are hidden only behind a previous
  block longer than the parameter lane's reads (a few tens of k-step
  cycles); a command of short blocks (one row tile of a small K) waits for
  them at each block start.
* INT4 DWCONV runs at the INT8 rate (section "INT4 weights").
* GROUPED MATMUL: a column range that does not start or end on a word
  boundary adds a short group, which takes a full group's A slots.
* A nibble plane: the A side reads each A word twice (once per group of
  eight elements).
* With ``HM_K``, the groups of pruned heads before the first kept head of
  a tile, and runs of pruned groups between kept heads longer than the
  group queues' lead, cost one cycle each at the array edge.

BF16
----

With IN_FMT = BF16 the sequencer feeds the array byte steps: a BF16 element
is two bytes (little endian), and the array takes them as two beats of one
k-step, low byte first (:doc:`array`, "BF16 and the PE pair"). Every ARRAY
opcode and layout runs in BF16: MATMUL with either A and either B layout,
CONV (any stride, dilation, kernel, batch and channels) with either B
layout, and DWCONV in grouped mode.

* Acceptance: the command's K (MATMUL) or C (CONV, DWCONV) is doubled into
  a byte count ``K' = 2K`` or ``C' = 2C`` when the fields are registered;
  C_PITCH must be at least ``2C``. Groups are eight byte steps (four BF16
  k-steps) per 64-bit word, with even ``len`` (``K'`` and ``C'`` are even),
  so the low byte of an element is always on an even byte column.
* K-contiguous sides (ROW): element ``k`` of a line is at bytes ``2k`` and
  ``2k+1``, and the strides, the pitch and the image stride are bytes
  already, so every address formula of "k-step loop and address formulas"
  holds unchanged with ``K'`` or ``C'``.
* K-major sides (kind COL2): an element k-step of a line is two bytes, so a
  lane's eight lines take two words per k-step (one word of four lines when
  a side has four lines, as in smallcell). A group of four k-steps is
  ``2 x 4`` slots (``1 x 4`` in smallcell): slot ``s`` reads, per lane
  ``l``, the word ``base + (k0 + s/2)*stride + 16l + 8(s mod 2)`` and writes
  its byte pair ``j`` into byte columns ``2(s/2)``, ``2(s/2)+1`` of line
  ``8l + 4(s mod 2) + j``; the column base is ``A + 2*m0`` or ``B + 2*n0``
  and a group advances by ``4*stride``. A K-major CONV weight row is
  ``(ky*KW + kx)*(C_PITCH/2) + c`` (the pixel pitch counted in elements),
  so a kernel position advances by ``C_PITCH*B_stride/2``. Both sides of
  a K-major pair have the same slot count per group and stay paced.
* DWCONV: the channel walk runs in bytes, ``2*n0 .. 2*(n0 + cols)`` in
  groups of eight bytes (four channels); byte step ``j`` of a group feeds
  column ``cb + j/2``, so each column's B is valid on the two beats of its
  own channel's k-step.
* Descriptor errors (check bit 4): a nonzero A_ZP, A_SIGNED or B_SIGNED,
  and K or C above 32767 (the byte count must fit in 16 bits). IN_FMT codes
  5 and above stay errors.
* Zero points: A_ZP is zero (checked at acceptance) and the emitter
  applies no B zero point to a BF16 command. With A_SIGNED and B_SIGNED
  clear each byte reaches the array as ``{0, byte}``.
* Record check (check bit 4): the zero-point lane reads word 1 of every
  record of a column block, as for INT8 (section "Zero-point lane"), before
  the block's first k-step, and checks byte 9 (the B zero point) of each.
  When one is nonzero the block's set is not given to the emitter: the
  emitter holds the block's first tile at the head of its group queue, when
  every tile of the earlier blocks has been emitted and has pushed its tile
  information entry. In that cycle the command raises ``NH_FLT_DESC`` with
  check bit 4 and the command's job, and the sequencer clears the tile
  loop, the k loop, both operand sides, their pacing, the zero-point lane,
  the emitter's group queue and the tile order FIFO and holds them clear
  until no read of the command is outstanding (responses arriving then are
  dropped; nothing is read, no k-step is emitted and no entry is pushed).
  The bank credits, the bank pointer, the emitter's E1/E2 registers and the
  checksum unit are not cleared, so the earlier tiles complete their
  k-steps, drains and checks. Then one tile information entry with
  ``ti_desc_err`` and ``ti_last`` follows the earlier entries, the vector
  unit completes the command with DESC_ERR after writing the earlier
  blocks' tiles, and the next command is accepted. So the output tiles of
  the earlier column blocks are written, and no tile of the failing block or
  of a later block is (their B rows may have been read ahead). Records of
  pruned heads (``HM_N``) and of a command without output rows are not read
  and so not checked. A record word that arrives poisoned is not checked
  (it raises the command's poison as any poisoned word); a poisoned response
  that arrives in the cycle the check ends the command or later is not
  consumed and raises no event.
* Flags: every byte step of a BF16 command carries ``k_fp``; ``k_hi`` is
  bit 0 of its byte column (the high byte). ``k_first`` and ``k_last`` mark
  the first and last byte step of the tile, as for INT8. Both flags follow
  the rows through the shared flag chain.
* Output element size: the tile's ``ti_c_addr`` is ``C + m0*C_stride +
  n0*size`` with size 1 (INT8, FP8 E4M3, FP8 E5M2), 2 (BF16) or 4 (INT32,
  FP32) bytes. Every OUT_FMT code is accepted without OUT_F8; with OUT_F8,
  OUT_FMT 0 and 1 are FP8 E4M3 and FP8 E5M2 and 2 and 3 fail check bit 6.
  The vector unit's floating-point output path serves BF16, FP32 and FP8
  outputs and every BF16 input. An FP8 output's tile information has
  ``ti_out_fmt`` INT8 (its element size), ``ti_out_f8`` set and
  ``ti_out_e5`` for E5M2.
* Tile information: ``ti_in_fmt`` is the command's IN_FMT.
* Checksum: the expected-sum FIFO entries carry the format; for a BF16 tile
  the drained sum is popped with its entry and not compared.
* Rate: a group of eight byte steps (four k-steps) is emitted in eight
  cycles, so each row's edge carries one BF16 k-step every two cycles and
  each pair does one multiply-accumulate per cycle: 256 BF16 MACs per cycle
  in macrocell and 8 in smallcell for MATMUL and CONV (the INT8 rate limits
  of "MACs per cycle" apply per byte step), and in DWCONV ``ARRAY_ROWS/2``
  per cycle (one column per k-step). The operand sides fetch the same words
  per cycle as for INT8; a BF16 command takes about the cycles of the INT8
  command with ``K' = 2K``.
* Banks: a BF16 row of K elements is ``2K`` bytes, so the rows of the BF16
  256x256x256 matmul (512 bytes) put every row of a word column in four
  banks; the B side runs one group ahead of the A side there (the B lead,
  section "Operand sides, lanes and the corner-turn register"), which
  leaves a bank conflict in two of the 64 groups of a row.

FP8
---

With IN_FMT = FP8 E4M3 or FP8 E5M2 (:doc:`../descriptors`, "FP8 inputs")
every element is widened to BF16 in the emitter, after the operand sides:
the tile loop, the k loop, both operand sides, the zero-point lane and the
corner-turn register handle an FP8 command as an INT8 command, and the
emitter turns each k-step into the two byte steps of the widened BF16
element, so that the array, the drain and the vector unit see a BF16
command. Every ARRAY opcode and layout that runs in BF16 runs in FP8:
MATMUL with either A and either B layout, C_TRANS, FP_PATH and IMP_HEAD,
CONV (any stride, dilation, kernel, batch and channels) with either B
layout, DWCONV in grouped mode, the keep list and both head masks.

* Acceptance: K (MATMUL) or C (CONV, DWCONV) is registered as it is, in
  elements (not doubled as for BF16); C_PITCH must be at least ``C``. The
  checks of check bit 4 are those of BF16: a nonzero A_ZP, A_SIGNED or
  B_SIGNED, and K or C above 32767. What BF16 refuses with check bit 10
  (GROUPED and its fields, A_PLANE) FP8 refuses in the same way.
* Walk and reads: element k of a line is byte k, so the groups, ``len``,
  ``sb``, the kinds (ROW, COL, BCAST; never COL2), the address formulas of
  "k-step loop and address formulas" and the slots per group are those of
  INT8: a group is up to eight element k-steps in one 64-bit word per line
  (ROW), one byte per element per line (COL), and a K-major CONV weight row
  is ``(ky*KW + kx)*C_PITCH + c`` (a kernel position advances by
  ``C_PITCH*B_stride``). So an FP8 command reads the words of the INT8
  command of the same shape, half the words of the BF16 command.
* K-range head mask: the head length is ``HEAD_K`` k-loop units (element
  k-steps, as INT8). A tile whose every K group is pruned pushes a zero
  group of one k-step, which the emitter turns into two byte steps without
  operands, as the zero group of a BF16 tile.
* Zero points: A_ZP is zero (checked at acceptance) and the emitter applies
  no B zero point. The zero-point lane checks byte 9 of every record of a
  column block as for BF16 (section "BF16", record check), with the same
  early end of the command at the failing block.
* Emission: each k-step of a group is emitted twice from the same byte
  column ``sb + j`` of both corner-turn halves: beat 0 (low byte, ``k_hi``
  = 0) and then beat 1 (high byte, ``k_hi`` = 1), both with ``k_fp``. A
  group of ``len`` k-steps is therefore emitted in ``2*len`` cycles, and
  both halves are released with the group's last beat. ``k_first`` is on
  beat 0 of the tile's first k-step, ``k_last`` on beat 1 of its last, the
  bank credit and the zero-point take at beat 0 of the tile's first
  k-step, the tile information push at beat 1 of its last. Only the
  conditions of a tile's first and last beat can hold a beat back, so a
  bubble can separate the two beats of a k-step only before the last beat
  of a tile (the array allows it, :doc:`array`, "BF16 and the PE pair").
  DWCONV: k-step j of a group feeds column ``cb + j`` (one channel per
  k-step, as INT8) on both its beats.
* Widening (``nh_opseq_widen``, one instance per array row and per array
  column): in E2 the byte of each row and column that E1 registered is
  widened to its BF16 value ``w`` and the beat selects ``w[7:0]`` (beat 0)
  or ``w[15:8]`` (beat 1) as the byte that the BF16 path carries, ``{0,
  byte}`` on the 9-bit operand; rows and columns without a valid operand
  are masked as for every format. Each row's and each column's element is
  widened once per beat by its own instance and reaches every PE of its
  row or column through the skew, so no conversion is repeated per PE.
  With ``x = {s, e, m}``:

  ===================== ================================= ==================================
  Input                 E4M3 (e 4 bits, m 3 bits)         E5M2 (e 5 bits, m 2 bits)
  ===================== ================================= ==================================
  zero (e = 0, m = 0)   ``{s, 15'b0}``                    ``{s, 15'b0}``
  subnormal (e = 0)     ``{s, 118 + p, (m << (7-p))       ``{s, 111 + p, (m << (7-p))
                        [6:0]}``, p the leading one of m  [6:0]}``, p the leading one of m
  normal                ``{s, e + 120, m, 4'b0}``         ``{s, e + 112, m, 5'b0}``
  e all ones            NaN if m = 7: ``0x7FC0``; else    infinity if m = 0: ``{s, 8'hFF,
                        normal                            7'b0}``; NaN otherwise: ``0x7FC0``
  ===================== ================================= ==================================

* Flags and tile information: the E1 and E2 format flags of an FP8 k-step
  are those of a BF16 byte step (``k_fp``), so the array computes the
  BF16 product and sums of the widened elements (:doc:`array`, "BF16 and
  the PE pair"). ``ti_in_fmt`` of an FP8 command is ``NH_FMT_BF16``: the
  drain and the vector unit handle the tiles as BF16 tiles (FP32 drain,
  floating-point output path, FP32 bias), and neither changes for FP8.
  ``ti_c_addr`` follows OUT_FMT as for every input format.
* Checksum: the taps see the widened bytes with the format flag of a BF16
  tile, so the expected sum is popped with its drained sum and not
  compared; CSUM_INJ is not taken at an FP8 tile's start (as for BF16).
* Rate: one element k-step every two cycles per row edge, as BF16: 256
  MACs per cycle in macrocell and 8 in smallcell for MATMUL and CONV, and
  ``ARRAY_ROWS/2`` per cycle in DWCONV. The operand sides load a group in
  the slots of an INT8 group (eight in macrocell for ROW, ``len`` for
  COL) while the emitter spends ``2*len`` cycles on it, so a side has
  twice the time it needs for a full group and a bank conflict of a slot
  costs no k-step then; a short last group of ``L < 4`` k-steps on a ROW
  side takes the eight slots of a full group against its ``2L`` emission
  cycles (macrocell). A command takes about the cycles of the BF16
  command of the same shape and reads half its words. The pacing of the
  sides (same-cycle slots, or the B lead for row strides that are a
  multiple of 512 bytes) is chosen by the INT8 rules.
* Not built: FP8 outputs (OUT_FMT has no FP8 code), the SPARSE bit (still
  reserved).

Verification status of FP8. The widening was compared with
``ml_dtypes.float8_e4m3fn`` and ``float8_e5m2`` on all 256 codes of each
format, both beats and the bypass (a directed bench of ``nh_opseq_widen``
that is not part of the repository): no difference. The suite's FP8 tests
(``test_fp8_matmul_random``, ``test_fp8_conv_random``, ``test_fp8_modes``,
``test_fp8_desc_errors``, ``test_fp8_abort_drain``, ``test_fp8_imp_head``,
written from the specification against the model) and the model's and the
environment's FP8 self-tests pass on this design in the smallcell
(``python3 dv/run_tests.py --config smallcell -k fp8 --jobs 2``). The
smallcell tests of the earlier formats that run the operand sequencer
(every test named with ``bf16``, ``matmul``, ``conv``, ``gemm``,
``int4``, ``int8``, ``requant``, ``array``, ``checksum``,
``desc_errors``, ``abort_drain``, ``attn_decode``, ``pruned`` and
``vec_drain``, 47 tests) pass on it as well. In the macrocell, every FP8
test of the suite that runs there (``test_fp8_matmul_random``,
``test_fp8_conv_random``, ``test_fp8_modes``, ``test_fp8_desc_errors`` and
``test_fp8_matmul_rate``) and ``test_bf16_macro`` pass on the design
before the INT4 upper-half change (which changes no cycle of a command),
and ``test_fp8_matmul_rate`` measures the 256x256x256
matmul with A [M][K] and B [N][K] resident at 65,695 cycles from issue to
completion for each format, with no empty k-step between the first and
the last (65,536 ideal; the BF16 command of the same shape takes 67,743,
its bank conflicts at 512-byte rows cost 2,040 cycles, which the FP8
command with its 256-byte rows and twice the time per loaded group does
not meet). Not run on this design: every other macrocell test.

INT4 weights
------------

With IN_FMT = INT4 (:doc:`../descriptors`, "INT4 weights") the A side
works as for INT8 and the B side reads packed weight bytes; each PE
column takes one byte per k-step, the weights of two adjacent output
channels, and the array forms two MACs per PE and k-step (:doc:`array`,
"INT4 weights at double rate"). Every MATMUL layout, C_TRANS, FP_PATH,
CONV, DWCONV, the keep list and both head masks run in INT4; GROUPED and
A_PLANE are descriptor errors (check bit 10), as are HM_N with a HEAD_N
that is not a multiple of ``2*ARRAY_COLS`` (check bit 8) and IN_FMT codes
3 and above (check bit 4).

Tiles and the walk. A tile is ``ARRAY_ROWS`` output rows by ``2*ARRAY_COLS``
output channels: column blocks are ``n0 = 0, 2*COLS, ...`` and PE column c
holds channels ``n0+2c`` and ``n0+2c+1``, packed column ``p = n0/2 + c``.
The B side reads packed columns exactly as INT8 reads columns, with
``p0 = n0/2`` for ``n0`` and ``ceil(N/2)`` for ``N``:

============ ================================ ===================================
Side         Kind                             Address of a word (INT4)
============ ================================ ===================================
B [N][K]     ROW, line c                      ``B + (p0+c)*B_stride + k0``
                                              (MATMUL) or ``+ (ky*KW+kx)*C_PITCH
                                              + c0`` (CONV)
B [K][N]     COL                              ``B + p0 + (k0+i)*B_stride + 8w``
                                              (MATMUL), ``B + p0 + ((ky*KW+kx)*
                                              C_PITCH + c0+i)*B_stride + 8w``
                                              (CONV)
B DWCONV     BCAST                            ``B + (ky*KW+kx)*B_stride +
                                              ((c0 >> 1) & ~7)``
============ ================================ ===================================

So the B side reads ``ceil(min(2*COLS, N - n0)/2)`` lines per tile (ROW), or
the K-major vector's ``COLS`` bytes per k-step (COL), the same words per
cycle as an INT8 command: A ``ARRAY_ROWS/8`` and B ``ARRAY_COLS/8`` words per
cycle at full rate in macrocell. The A side, its addresses and the k-step
loop (groups of eight k-steps, ``len``, ``sb``, the K-range head mask) are
those of INT8. The tile loop steps the output address by ``2*COLS*size``
per block (C_TRANS: ``2*COLS*C_stride``) and the parameter address by
``32*COLS``; with HM_N a block of ``2*COLS`` channels lies in one head.

DWCONV. The channel walk covers the tile's ``2*COLS`` channels ``n0 ..
min(N, n0 + 2*COLS)``, in groups of up to eight channels inside one A word
(as INT8: ``c0`` steps by 8, ``len = min(8, end - c0)``). The group's B word
holds channels ``(c0 & ~15) .. (c0 & ~15) + 15``, and its k-step j (channel
``ch = c0 + j``) takes byte ``(ch >> 1) mod 8`` of that word, nibble
``ch & 1``, into the same nibble (``w0`` or ``w1``) of column ``(ch - n0) >> 1``;
the other nibble of that column and every other column carry no weight
(the column's other weight is 0, the others have no valid B). One output
is updated per k-step: ``ARRAY_ROWS`` MACs per cycle, the INT8 rate. The A
row carries one activation per cycle, and a depthwise output needs the
activation of its own channel, so the second product of a PE would need a
second activation per row and cycle (the A bandwidth that the design
avoids).

Zero points. The parameter lane reads ``min(2*COLS, N - n0)`` records per
block (channel ``n0 + j`` at ``P + 16*(n0+j) + 8``) and writes bits 3:0 of
byte 1 of each word into nibble j of the next-block zero-point register
(bits ``4j+3 .. 4j``: the register keeps its ``8*COLS`` bits).

E2 (emitter). For an INT4 k-step the B byte ``x`` of column c gives
``w0 = {s & x[3], x[3:0]} - {s & zb0[3], zb0}`` and ``w1 = {s & x[7],
x[7:4]} - {s & zb1[3], zb1}`` (``s`` = B_SIGNED, ``zb0``, ``zb1`` the
nibbles 2c and 2c+1 of the current zero points), each a 5-bit signed
value. Column c is valid when channel ``n0+2c`` is below N (``ti_cols`` of
the packed columns); ``w1`` is forced to 0 when channel ``n0+2c+1`` is at
or above N, and in DWCONV the nibble that the k-step does not feed is 0.
The A operand, the masks of rows and the skew are those of INT8. Every
k-step of the command carries ``k_i4``; ``k_hi`` is set on every k-step of a
tile with ``N > n0 + COLS`` (a wide tile).

Checksum. The B tree sums, per k-step, ``w0 + w1`` of each valid column
(a 6-bit value, sign-extended to the tree's 9-bit inputs after the E2
register; the tree is the INT8 one), the A tree as for INT8, so
the tile's expected sum is ``sum over k of (sum over r of a) x (sum over c
of (w0 + w1))``, which equals the sum of all ``2 x ROWS x COLS``
accumulators of the tile modulo 2^32 (:doc:`accum`, "Checksum" and "INT4
tiles"). One expected sum per INT4 tile; the event's address is the
tile's ``ti_c_addr`` of its lower half. Injection (CSUM_INJ) works on INT4
tiles as on INT8 tiles; the chosen column is a PE column.

Tile information. An INT4 tile gives two entries in tile order, pushed in
consecutive cycles at the tile's end (``ti_ok`` requires room for both):
the lower half, with ``ti_c_addr = C + m0*C_stride + n0*size``, ``ti_p_addr
= P + 16*n0``, ``ti_cols = min(COLS, N - n0)``, ``ti_col0 = n0``, and, for a
wide tile, the upper half with ``n0 + COLS`` in place of ``n0`` in each of
them (C_TRANS: ``C + (n0 + COLS)*C_stride + m0*size``) and ``ti_cols =
min(COLS, N - n0 - COLS)``. ``ti_rows``, the format fields and the
command's fields are the same in both; ``ti_in_fmt`` is INT4 (the vector
unit takes it as an integer input). ``ti_last`` is on the command's last
entry only (the upper half of its last tile, or the lower half of a last
tile that is not wide), which waits in the hold register as before; a
``ti_poison`` covers both entries of a tile. The drain delivers the halves
in the same order (:doc:`accum`, "INT4 tiles"), so each vector of the drain
meets its own entry and the vector unit sees two ordinary tiles.

Rate. A tile of K k-steps computes ``2 x ROWS x COLS x K`` MACs in K
k-step cycles: 1,024 MACs per cycle in macrocell and 32 in smallcell for
every MATMUL and CONV layout, with the INT8 limits per group (a last group
of L k-steps at ``L/8`` of it on a ROW side, conv channel groups below
eight). Tiles are twice as wide, so an INT4 command has half the tiles of
the INT8 command of the same shape; per tile the drain takes twice the
steps (32 in macrocell), which the bank credits hide behind a tile of more
than about 90 k-steps.

Target (macrocell): INT4 256x256x256 with A [M][K] and B [N][K] (128
packed rows of 256 bytes) resident at the INT8 target's placement (A at
0x00000, B at 0x10000), INT8 output; at most 19,000 cycles from issue to
completion, 16,384 ideal (8 row tiles x 8 column blocks x 256 k-steps).
The B lines of a block are packed rows ``p0 .. p0+15`` with ``p0`` a
multiple of 16 and 256 bytes apart, so the bank schedule of the INT8 target
(section "Bank schedule and cycle analysis of the matmul target") holds
unchanged and the operand reads are conflict free. Budget (computed, not
measured): 16,384 k-step cycles, 56 cycles to the first k-step, about 91
from the last k-step to completion (the INT8 figure of 75 plus the 16
drain steps of the last tile's upper half): about 16,531 cycles. The
parameter lane reads 32 records per block against 2,048 k-step cycles per
block.

Verification status of INT4. With the INT4 datapath in place (array,
sequencer, drain), the smallcell tests ``test_gemm_random``,
``test_gemm_layouts``, ``test_conv_random``, ``test_dwconv_random``,
``test_matmul_keep``, ``test_matmul_grouped``, ``test_matmul_nibble``,
``test_matmul_gkmajor``, ``test_matmul_acc_c``, ``test_matmul_ctrans``,
``test_bf16_gemm_random``, ``test_bf16_conv_random``,
``test_bf16_dwconv_random``, ``test_array_no_bubble``,
``test_array_block_switch``, ``test_array_ecc_swap``,
``test_checksum_inj``, the three ``test_requant_*`` tests and
``test_attn_decode_random`` pass (``python3 dv/run_tests.py --config
smallcell -k NAME --no-units --no-pytest --jobs 2``; run before a one-line
fix of the INT4 DWCONV B address, which an INT8 command does not use;
``test_gemm_random`` and ``test_dwconv_random`` were run again after it
and pass). During the design a directed smallcell bench that is not part
of the repository compared 13 INT4 commands with NumPy element by element,
every bound checker on: MATMUL with either B layout, signed and unsigned
weights, random A_ZP and 4-bit zero points, N odd, below, equal to and
above ``ARRAY_COLS`` and ``2*ARRAY_COLS`` (tiles with and without an upper
half), K with and without a short last group; CONV with stride, dilation
and both B layouts; DWCONV with an odd channel count and with two column
blocks: no difference and no checker message. On the final design the
suite's INT4 tests ``test_int4_gemm_random``, ``test_int4_conv_random``,
``test_int4_modes`` and ``test_int4_abort_drain`` (smallcell, against the
model and onnxruntime) pass, and so do ``test_abort_drain``,
``test_bf16_abort_drain``, ``test_desc_errors`` and
``test_ext_desc_errors``. Not run on this design: every macrocell test,
among them ``test_int4_matmul_target`` (the INT4 target's cycle count is
not measured), ``test_matmul_target`` and ``test_bf16_matmul_target``.

Grouped MATMUL, nibble-plane A, transposed output
-------------------------------------------------

The MATMUL mode word (word 13, :doc:`../descriptors`, "ARRAY: MATMUL, CONV,
DWCONV") is registered at acceptance (``grouped``, ``a_plane``, ``c_trans``,
``group_k``); all of it zero is the plain MATMUL. Checks: bits 8, 10 and 11
of the check table. ``N*GROUP_K`` is formed in setup by a sixth
shift-and-add unit (32-bit product, so no wrap hides a difference) beside
the stride products.

GROUPED (k loop, ``nh_opseq_kloop``). Output column ``n`` sums ``k`` in
``[n*GROUP_K, (n+1)*GROUP_K)`` and ``b(k,n) = B[k]``. The columns of a
block are consecutive groups of k, so a tile walks its columns ``c = 0 ..
ti_cols-1`` in order and each column's k range in groups that end at the
next word boundary or at the column's end: a group starts at ``k``, has
``sb = k mod 8`` and ``len = min(8 - sb, end - k)``, reads the A word
``Aline[r] + (k & ~7)`` on every A line (ROW) and the B word ``B + (k &
~7)`` on lane 0 (BCAST, every line), and feeds column ``c`` only (the
emitter's grouped mode of DWCONV with the group's column instead of one
column per k-step). The first k of a block is walked, not multiplied: 0 for
the first block, and each next block adds ``GROUP_K*ARRAY_COLS`` (a shift).
The sides are never paced in this mode.

* Head mask (KL_EN, KL_HEADS): the header's HEAD_MASK names the kept columns;
  at each tile the loop forms the tile's kept-column mask (column ``c`` kept
  when ``c < ti_cols`` and head ``n0 + c`` is at or above 16 or its bit is
  set). A pruned column takes one k-loop cycle, pushes nothing and advances
  the k walk past its range; the first and last flags go to the first and
  last kept groups. A tile with no kept column pushes the zero group of the
  K-range head mask (one k-step without operands, its sums zero). The mask
  goes with the tile to the emitter and into the tile information
  (``ti_col_mask``), so the vector unit can leave the pruned columns
  unwritten. A poisoned header makes the command one tile of zero rows, as
  for the other head masks.
* Rate: one column is valid per k-step, so ``ARRAY_ROWS`` MACs per cycle
  when every group has eight k-steps (``GROUP_K`` a multiple of 8: every
  group starts on a word boundary). A ROW A side takes eight slots per group
  in macrocell (four in smallcell) whatever its length, so a column whose
  range does not start or end on a word boundary adds a short group, and a
  group of ``len`` k-steps runs at ``len/8`` of that rate (``len/4`` in
  smallcell, where the A side needs four cycles).

A nibble plane (A_PLANE 1 or 2; ``a_nib``). The B side and the k loop walk
elements as for INT8 (groups of eight k-steps that one B word covers); the A
side reads, for a group starting at element ``k0``, the A word at byte
``(k0 >> 1) & ~7`` of each line, so two consecutive groups read the same A
word (the A side reads as many words per group as for INT8 bytes; the
second read could be saved, but a ROW side has one word per line and
group). The group carries ``ahi = k0[3]``: the emitter selects byte column
``{ahi, e[2:1]}`` of the A half for byte column ``e = sb + j`` of the B half,
and in E2 takes bits 3:0 (even element, ``e[0]`` = 0) or 7:4 of it: the
high plane's nibble becomes bits 7:4 of a signed byte (16 times its value,
its weight in an INT8 key), the low plane's bits 3:0 of an unsigned byte,
before the usual subtraction (A_ZP is zero). With GROUPED a group lies inside one aligned 8-element block,
so ``k0 mod 16 = 8*ahi + sb`` holds there too. Rates are those of INT8.

C_TRANS (``nh_opseq_tile``). Element ``(m, n)`` is at ``C + n*C_stride +
m*size``: the row walk steps the output address by the element size instead
of C_stride and a column block by ``ARRAY_COLS*C_stride`` instead of
``ARRAY_COLS*size``, so ``ti_c_addr`` is the address of element (tile row 0,
tile column 0) and ``ti_c_stride`` (the command's C_stride) the bytes between
output columns; ``ti_c_trans`` is set on every entry of the command. The
vector unit stores such a tile column by column and takes the other tile
information fields (``ti_col_mask``, ``ti_acc_en``, ``ti_acc_addr``,
``ti_acc_stride``, ``ti_fp_path``, ``ti_imp_head``, ``ti_col0``) as its page
describes ("MATMUL mode fields of the drain" in :doc:`vector`). The test
runs described below were made before the vector unit took these fields;
with it, ``test_matmul_grouped``, ``test_matmul_ctrans``,
``test_matmul_gkmajor``, ``test_matmul_acc_c`` and ``test_matmul_imp_head``
pass (smallcell).

Attention extensions of the grouped MATMUL
------------------------------------------

The QK^T and PV sub-commands of single-query attention (:doc:`attn`,
"Single query (decode)" and "Extensions of other units") add these fields
to the GROUPED MATMUL (:doc:`../descriptors`, "ARRAY: MATMUL, CONV,
DWCONV"); each one zero gives the grouped MATMUL above. They are registered
at acceptance (``a_gkmajor``, ``a_gstride``, ``b_gstride``, ``group_skip``,
``acc_en``, ``acc_base``, ``acc_stride`` in ``nh_opseq_cmd``); their checks
are bits 1 and 10 of the check table.

A_GKMAJOR (``a(m, n*GROUP_K + j) = A[j*A_stride + n*A_GSTRIDE + m]``). The A
side takes COL groups, the K-major vectors of the A_KMAJOR path: slot ``i``
of a group reads, per lane ``l``, the word ``base + i*A_stride + 8l`` and
the corner turn writes its bytes into byte column ``sb + i`` of the lane's
eight lines. The k loop keeps the column's A base ``A + m0 + n*A_GSTRIDE``
(the tile loop adds ``n0*A_GSTRIDE``, walked by ``ARRAY_COLS*A_GSTRIDE`` per
column block, to the row tile's ``A + m0``; the k loop adds A_GSTRIDE per
column). The first group of a column starts at that base; a later group of
the same column carries ``ga_cont`` and starts at the A side's running
k-step address, which the previous group left one A stride past its last
k-step, so no ``len*A_stride`` product is needed. A_GSTRIDE is a multiple
of 8 (check bit 1), so with ``m0`` a multiple of ``ARRAY_ROWS`` every COL
word of the macrocell is aligned; in the smallcell (four lines in one
word) the lines start at byte 0 or 4 of the word, as for A_KMAJOR.

B_GSTRIDE (``b(n*GROUP_K + j, n) = B[n*B_stride + j]``). The B side still
reads one BCAST word per group, at the byte address ``B + n*B_stride + j``
of the group's first element (the tile loop hands over ``B + n0*B_stride``,
the k loop adds B_stride per column and keeps ``j``, the k-step within the
column). Every BCAST word is rotated in the loader so that the byte at the
address's offset lands in byte column ``sb`` of the group (a rotation by
``offset - sb`` bytes; zero for the plain grouped B at ``B + k``, and for
DWCONV, whose offsets are now byte addresses too).

Group boundaries. A group lies inside one word of every side that reads
whole words in its k order: a row-major A and a B at ``B + k`` end it at a
word boundary of ``k``, a B_GSTRIDE B at a word boundary of ``j``, and the
column end ends it too. The group's first byte column ``sb`` is ``k mod 8``,
except for A_GKMAJOR with B_GSTRIDE, where only ``j`` boundaries split and
``sb = j mod 8`` (the COL side places a group at any byte column).

* PV (A_GKMAJOR and B_GSTRIDE): groups of eight k-steps from ``j = 0`` of
  every column, so ``GROUP_K`` a multiple of 8 runs at ``ARRAY_ROWS`` MACs
  per cycle; a column's last group of ``GROUP_K mod 8`` k-steps takes
  ``len`` slots.
* B_GSTRIDE with a row-major A and ``GROUP_K`` not a multiple of 8: the
  ``k`` and ``j`` boundaries differ from the second column on, so a column
  splits into groups of at most ``8 - (k mod 8)`` and ``8 - (j mod 8)``
  k-steps: correct, at a lower rate (each group takes a full ROW group's
  slots on the A side).
* A_GKMAJOR with B at ``B + k``: ``k`` boundaries, as the plain grouped
  MATMUL.

GROUP_SKIP. The k loop's kept-column mask of a tile also clears column
``c`` when ``n0 + c < 16`` and GROUP_SKIP bit ``n0 + c`` is set (with or
without KL_HEADS, both masks apply). A skipped column costs one k-loop
cycle, its k range is walked past and its A and B bases step as for a
pruned head; the mask goes into ``ti_col_mask``, and a tile whose columns
are all skipped pushes the zero group.

ACC_C, FP_PATH, IMP_HEAD. The operand sequencer computes nothing for them:
they go to the vector unit in the tile information. ``ti_acc_addr`` is
walked by the tile loop beside the output address (element size 4, stride
ACC_STRIDE, transposed with C_TRANS): ``ACC + m0*ACC_STRIDE + 4*n0`` or
``ACC + n0*ACC_STRIDE + 4*m0``; ``ti_col0`` is ``n0``. Both travel from the
k loop's take of a tile to the tile's end at the emitter in the tile order
FIFO of ``nh_opseq_datapath`` (eight entries: the k loop holds one tile and the
emitter queue the last groups of at most four more), and enter the tile
information entry with the emitter's fields. ``ti_acc_en``,
``ti_acc_stride``, ``ti_fp_path`` and ``ti_imp_head`` are the command's;
``ti_imp_head`` is set for IMP_HEAD with or without GROUPED, and without
GROUPED ``ti_imp_one`` is set and ``ti_imp_hidx`` is word 14 bits 7:0
(both zero otherwise).

Cycles of the target's chunk (macrocell, 32 tokens, 16 heads, D = 64; from
the attention sequencer page's sub-commands, computed from the rates above,
not measured: no test runs these commands in the macrocell):

============ ===================================== ============================
Command      Shape                                 k-step cycles
============ ===================================== ============================
QK^T A(c)    M = 32 tokens, N = 16 heads, GROUP_K  16 columns x 8 groups of 8:
             = 64, A = K buffer rows of 1,024      1,024 at full rate (rows
             bytes, 1,032 apart (row-major), B =   ``KS`` apart, below; 2,048
             Q                                     with rows 1,024 apart)
PV(c, U)     M = 64 dimensions (two row tiles), N  2 tiles x 16 columns x 4
             = 16 heads, GROUP_K = 32, A_GKMAJOR   groups of 8: 1,024
             (A_GSTRIDE 64, A stride 1,024),
             B_GSTRIDE (B stride TP)
============ ===================================== ============================

Both are ``32*16*64`` MACs at ``ARRAY_ROWS = 32`` MACs per cycle; each
command adds about 130 cycles of setup, first load, skew and drain
(section "Latency" and the cycle budget of the matmul target; the grouped
setup adds the ``N*GROUP_K`` product, at most 16 cycles, beside the stride
products). The PV's COL slots read four consecutive words per k-step (one
per lane), which fall in four different banks, so it runs without bank
conflicts. The QK^T's row-major A reads word column ``g`` of 32 rows 1,024
bytes (128 words) apart: the bank ``a[3:0] ^ a[7:4]`` of row ``m`` depends on
``m[0]`` only, so the four lanes of a slot fall in two banks and every slot
takes two cycles: the QK^T of a chunk would run at half rate (about 2,048
+ 130 cycles). The attention sequencer therefore pads its K buffer rows by
one word (row stride ``KS = EK + 8``, 1,032 bytes here, attention sequencer
page, "Terms"), which puts the four rows of a slot in four banks except
in about 2% of the slots (24 of the 1,024 slots of a chunk for a 64-byte
aligned buffer, where the row offset carries into bit 4 of the word
address): the A(c) of the table reads rows ``KS`` apart and runs at about
full rate (about 1,050 + 130 cycles; computed, not measured).

Checksum fault injection
------------------------

``nh_opseq_emit`` takes the armed CSUM_INJ register (``csum_inj_arm``) at
the first k-step of the next INT8 tile: it registers the row, column,
target and mask, pulses ``csum_inj_taken`` (the register file clears the
arm bit), and sets ``k_inj`` on that tile's first and last k-step in the
flag chain; at the edge ``k_inj`` reaches only the chosen row (a row at or
above ``ARRAY_ROWS`` receives none and the tile is not corrupted). The
array corrupts the chosen PE's product (first k-step) or accumulator (last
k-step) (:doc:`array`, "Checksum fault injection"), and the checksum compare
of that tile raises CHECKSUM. BF16 tiles never take the arm. An abort clears
the registered injection but not the arm bit of a tile not yet started.

Verification status
-------------------

Tested at the top level with every bound checker on (``nh_opseq_chk``,
``nh_array_chk``, ``nh_accum_chk`` and the common cells' checkers), results
against the model and onnxruntime (:doc:`../testplan`, "Compute path"):

* smallcell: ``test_gemm_random``, ``test_gemm_layouts``,
  ``test_conv_random``, ``test_dwconv_random``, ``test_array_no_bubble``,
  ``test_array_block_switch``, ``test_array_contention`` and
  ``test_array_ecc_swap`` (a double-bit error in an operand word read across
  a buffer swap: the job aborts and no row of a tile after the poisoned read
  is written);
* macrocell: ``test_gemm_macro``, ``test_conv_macro``,
  ``test_array_no_bubble_macro``, ``test_array_block_switch_macro`` and
  ``test_matmul_target``.

Each of these compares the final fault record with the model, which raises
no CHECKSUM event, so a checksum event on correct data fails the test. No
test makes a drained sum or an accumulator wrong, so the suite does not show
a CHECKSUM event being raised; nor does any test run a poisoned command to
its end at log severity (``test_array_ecc_swap`` aborts at the default
severity).

BF16 and checksum injection: the INT8 tests above were run again with the
BF16 paths (byte steps, COL2 groups, the format flags) and the injection
logic in place and pass; ``test_matmul_target`` still measures 32,899
cycles. The suite of this release has no BF16 command test and no
injection test, so the BF16 address walks, the COL2 corner turn and the
injection path are not exercised by it.

The bound checker ``nh_opseq_chk`` asserts, besides the issue port, lane,
tile information and credit rules, that every tile information entry pushed
after a poisoned response of the running command carries ``ti_poison``,
that the parameter lane requests only banks that no operand lane requests
in the same cycle, that each tile's expected checksum equals an independent
sum of its E2 operands, that the expected-sum FIFO never refuses a push and
holds an entry for every drained sum, and that at most one checksum event is
pending. ``nh_accum_chk`` compares each drained sum with its own sum of the
tile's vectors at the drain port.

B lead and mode word. With the B lead and the MATMUL mode word in place,
the smallcell tests ``test_desc_errors``, ``test_gemm_random``,
``test_gemm_layouts``, ``test_conv_random``, ``test_dwconv_random``, every
``test_bf16_*`` test of the smallcell, ``test_array_no_bubble``,
``test_array_block_switch``, ``test_array_contention``,
``test_array_ecc_swap``, ``test_matmul_keep``, ``test_pruned_layers``,
``test_pruned_tokens``, ``test_checksum_inj``, ``test_int8_fp_outputs`` and
the three ``test_requant_*`` tests pass; in the macrocell
``test_matmul_target`` (32,904 cycles, unchanged), ``test_bf16_matmul_target``
(67,743 cycles), ``test_gemm_macro``, ``test_conv_macro``,
``test_array_no_bubble_macro``, ``test_array_block_switch_macro``,
``test_bf16_macro``, ``test_desc_errors``, ``test_array_ecc_swap``,
``test_checksum_inj`` and ``test_array_contention`` pass (the last one ran
past the runner's default time limit on a loaded machine and was rerun with
a longer limit). The mode-word tests
``test_matmul_nibble``, ``test_matmul_grouped``, ``test_matmul_ctrans`` and
``test_ext_desc_errors`` (smallcell, written from the descriptor text) were
run on this RTL: the nibble-plane and descriptor-error tests pass; every
grouped case matches NumPy in its kept rows and columns, and the head-mask
cases fail only because the vector unit writes the pruned columns
(``ti_col_mask`` is not taken there); the transposed-output test fails
because the vector unit stores C_TRANS tiles row-major.

Command intake module, skew delay lines and drain copies. With
``nh_opseq_intake`` split from ``nh_opseq``, the edge skew on
``nh_delay_line`` and the drain control's per-column copies as
``nh_dup_reg`` (:doc:`accum`), the 40 smallcell tests that ``-k matmul -k
conv -k bf16 -k int4 -k fp8 -k csum -k drain -k array`` selects pass
(``python3 dv/run_tests.py --config smallcell``, the same 40 pass on the
design before). Each of those tests was also run on both designs with a
tracer bound to every ``nh_opseq`` and ``nh_accum`` instance (a
verification aid that is not part of the repository), which wrote every
change of the sequencer's outputs (issue port, OPA and OPB requests, fault
events, tile information, array edge) and of the drain's outputs with its
cycle; with each data field masked by its valid bit, the traces of the
two designs are identical from the end of reset in all 40 tests, among
them every smallcell ``test_matmul_*`` test. In the macrocell
(``--config macrocell``) ``test_matmul_target`` (32,904 cycles),
``test_bf16_matmul_target`` (67,743), ``test_int4_matmul_target``
(16,536), ``test_abort_drain`` and ``test_array_contention`` pass on this
design, the three targets with the figures of the design before; no
macrocell trace was taken.

Attention extensions. With A_GKMAJOR, B_GSTRIDE, GROUP_SKIP and the new
tile information in place, the smallcell tests ``test_desc_errors``,
``test_ext_desc_errors``, ``test_gemm_random``, ``test_gemm_layouts``,
``test_conv_random``, ``test_dwconv_random``, the seven ``test_bf16_*``
tests, the four ``test_array_*`` tests, ``test_matmul_keep``,
``test_pruned_layers``, ``test_pruned_tokens``, ``test_checksum_inj``,
``test_int8_fp_outputs``, the three ``test_requant_*`` tests and
``test_matmul_nibble`` pass; ``test_matmul_grouped`` fails as before, only in
its head-mask cases (the vector unit writes the pruned columns). No
macrocell test was run with these changes.

The tests of these fields (smallcell, written from the attention sequencer
page) were run on this RTL. ``test_matmul_gkmajor``: every case without
C_TRANS (random shapes with GROUP_K 1 and 6, A_GKMAJOR alone with B at
``B + k``, GROUP_SKIP, a keep list) matches NumPy in every kept element; the
C_TRANS cases differ from NumPy (the vector unit stores those tiles
row-major, so their values were not checked in place), and the GROUP_SKIP
and KL_HEADS cases fail because it writes the skipped columns.
``test_matmul_acc_c`` and ``test_matmul_imp_head`` fail as the vector unit
takes neither ACC_C, FP_PATH nor IMP_HEAD yet (no partial added, integer
output path, head table zero). ``test_att_ext_desc_errors``: every MATMUL
case completes with DESC_ERR and the fault record of the aborted case
matches the model; the test fails on its VEC cases (not built) and on a
memory difference of the copied output region in every job. The B word
rotation of B_GSTRIDE with a row-major A and ``GROUP_K`` not a multiple of
8 is run by no test (``B_GSTRIDE alone`` has ``GROUP_K`` 8).

Area changes (section "Area"). With the FIFOs as ``nh_fifo_rf``, the
loader's single rotation and the 4-bit factor multipliers, the smallcell
tests ``test_gemm_random``, ``test_gemm_layouts``, ``test_conv_random``,
``test_dwconv_random``, the seven ``test_bf16_*`` tests, the four
``test_array_*`` tests, the three ``test_requant_*`` tests,
``test_checksum_inj``, ``test_pruned_layers``, ``test_pruned_tokens``, the
three ``test_abort_*`` tests, ``test_desc_errors``, ``test_ext_desc_errors``,
``test_int8_fp_outputs``, ``test_matmul_keep`` and ``test_matmul_nibble``
pass. ``test_matmul_grouped``, ``test_matmul_ctrans``,
``test_matmul_gkmajor``, ``test_matmul_acc_c`` and ``test_matmul_imp_head``
fail as their known-failure entries state (results differ from NumPy only
in C_TRANS cases, pruned or skipped columns written, no ACC_C partial, a
zero head table), with no message from a bound checker; their logs were
compared with those entries, not with a run of the earlier RTL. No
macrocell test was run with these changes.

Head mask and BF16 record check. With the setup mask of kept heads with
columns, the tile of no row and no column of a command without output rows
and the BF16 record check with its early end, the smallcell tests
``test_matmul_keep``, ``test_int4_modes``, ``test_matmul_grouped``,
``test_pruned_layers``, ``test_pruned_tokens``, ``test_bf16_gemm_random``,
``test_bf16_conv_random``, ``test_gemm_random``, ``test_conv_random``,
``test_ext_desc_errors``, ``test_desc_errors``, ``test_attn_decode_random``
and ``test_attn_layers`` pass, and so do the smallcell ``test_abort_*``,
``test_array_*``, ``test_bf16_*``, ``test_int4_*``, ``test_matmul_*`` and
``test_requant_*`` tests, ``test_att_ext_desc_errors``,
``test_attn_abort``, ``test_attn_cascade_decode``,
``test_attn_keep_order``, ``test_attn_nibble``, ``test_checksum_inj``,
``test_dwconv_random``, ``test_ecc_poison``, ``test_gemm_layouts``,
``test_int8_fp_outputs``, ``test_vec_drain_race`` and
``test_vector_during_drain``; ``test_attn_many_random`` fails as its
known-failure entry states. The tests of these cases,
``test_matmul_head_mask_tail`` (HEAD_MASK bits of heads without columns),
``test_matmul_heads_all_pruned`` (``HM_N`` with every head pruned) and
``test_bf16_record_zero_point`` (the record check), pass in the smallcell
and fail on the design before these changes. No macrocell test was run
with these changes.

``nh_opseq_pace_chk`` (bound to ``nh_opseq_operands``) asserts that paced
sides without the B lead issue their slots together and, with the B lead,
that a paired slot has the same slot index on both sides, that A issues
only while B is a group ahead and B only together with A then, and that
the A group queue holds exactly the lead's groups more than the B queue.
``nh_opseq_kloop_chk`` also asserts that a GROUPED group lies inside one
word and feeds a kept column of its tile, that a continued A group
(``ga_cont``) is a COL group of a GROUPED MATMUL, and that a grouped B
word's element offset and the group's first byte column both leave the
group inside one word; it covers a continued A_GKMAJOR group and a rotated
B word. ``nh_opseq_chk`` asserts that the tile order FIFO never refuses a
push and holds an entry at every tile end.

``nh_opseq_chk`` also asserts, for the column head mask, that the setup
mask has no bit of a head without output columns, that the tile loop never
holds a column block at or past N (waiting, walking or skipping), and that
it walks only blocks of kept heads; for a command without output rows, that
its tiles have no column, its entries no column, and that it reads nothing
of A, B or the zero points while it runs; and for the early end of a BF16
command, that the DESC event follows in the next cycle, that no read, tile
start, tile end or tile information push happens while the datapath is
cleared, and that the descriptor error entry follows once no read is
outstanding (responses during the clearing do not count as the command's
poison). It covers a command without output rows under ``HM_N`` and an
early end.

``nh_opseq_klhdr_chk`` (bound to ``nh_opseq``) asserts that the keep-list
header read holds OPA lane 0 with a stable address until granted and only
while the A side requests nothing on that lane, that its response is a
lane-0 response kept from the A side, and that no tile starts before the
header check is done; it covers a header read and a command without output
rows.

``nh_opseq_kloop_chk`` (bound to ``nh_opseq_kloop``) asserts that a group
goes to both operand side queues in the same cycle and to the emitter queue
with them, that a zero group goes to the emitter queue alone as its tile's
first and last group, that a group of a pruned head is offered to no queue,
and that the first flag is on the first emitter push after a last flag (or
after reset or abort); it covers a pruned group and a zero group.
