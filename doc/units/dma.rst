DMA engine (``rtl/dma``)
========================

The DMA moves 3-D strided tiles between memory and the scratchpad and
inside the scratchpad for the four DMA engines (DMA0 to DMA3), with halo
padding on reads, over one AXI4 manager that it shares with the command
processor's memory port. Descriptor fields and statuses are those of
:doc:`../descriptors` ("DMA", "Statuses"); the ports are those of
:doc:`../interfaces` ("Top-level ports", "Engine issue ports", "Fault event
ports", "Scratchpad client ports", "Command processor memory port").

Blocks
------

=============== ===============================================================
Module          Function
=============== ===============================================================
nh_dma          Top of the unit: the shared keep-list reader's owner
                register, quiesce, performance pulses, fixed AXI attributes;
                connects nh_dma_ctl and nh_dma_dp.
nh_dma_ctl      Control side: the four channels and the routing of the data
                side's done and error reports to them, the start fields of
                the keep-list reader's owner and the reader, fault event
                arbitration.
nh_dma_dp       Data side: burst issue, the two response timers, read path,
                W builder and write side, fill writer, lane issuer.
nh_dma_chan     One channel: one-entry command queue, descriptor checks,
                descriptor state, outstanding counters, in-order completion
                and the channel's fault event; the request for the shared
                keep-list reader.
nh_dma_walk     3-D walk of a channel's active descriptor: destination rows,
                burst split, fill operations, burst and fill output
                registers; keep-list rows and skipped head planes.
nh_dma_klist    Keep-list reader, one shared by the four channels: slot
                header read, window, index word prefetch, index checks,
                gather/scatter row addresses (a stride accumulator over
                the index gaps).
nh_dma_err      First failure of a channel's active descriptor in burst
                order.
nh_dma_issue    AR arbitration with the read ID pool and the staging room
                check, the command processor's read request, builder input
                arbitration.
nh_dma_axi_arb  Round-robin arbiter with a registered output (AR requests;
                channel bursts into the builder; AW requests inside
                nh_dma_wr).
nh_dma_rd       R register, burst contexts and per-ID state, routing by RID,
                staging writes, end of burst (drain or discard), command
                processor read data, read error and timeout reports.
nh_dma_rbuf     Read staging buffer (``nh_rf_1r1w``), allocation ring,
                drain queue (``nh_fifo_rf``) and drain reader.
nh_dma_ralign   Byte masks and realignment of drained and DIR 2 beats to
                scratchpad words, carry words, pushes into the lane issuer,
                FIFO credits.
nh_dma_wbld     Scratchpad reads of DIR 1 and DIR 2 bursts: read groups, tag
                FIFO (``nh_fifo_rf``), in-order data collection, beat
                assembly and strobes,
                W buffer writes (DIR 1), beats to the R path (DIR 2,
                through an ``nh_fifo_rf``), poison reports.
nh_dma_wr       W buffer (``nh_rf_1r1w``), queue of filled bursts, write ID
                pool, AW arbitration with the command processor, W sender,
                B handling, write error and timeout reports.
nh_dma_fill     Halo pad writer: fill operations from the channels into word
                groups with byte masks.
nh_dma_lanes    Scratchpad lane issuer: data and tail FIFOs of the R path,
                the issue register on the DMA client port, per-channel
                pending-write counters, reads in flight, keep-list word
                reads and their response times.
nh_dma_tmr      Per-burst response timer of one ID pool (one instance for
                read IDs, one for write IDs).
=============== ===============================================================

Parameters
----------

``AXI_DATA_W`` (64 to 1024, a power of two), ``AXI_ID_W`` (at least
``clog2(RD_BURSTS+1)`` and ``clog2(WR_BURSTS+1)``), ``RD_BURSTS`` and
``WR_BURSTS`` (1 to 64), ``SPAD_KB`` (a power of two) and
``MAX_BURST_BEATS`` (1 to 256: the configuration's burst cap, 256 in
macrocell and 16 in smallcell). Derived: ``BB = AXI_DATA_W/8`` bytes per
beat, ``DMA_LANES = AXI_DATA_W/64``, ``SPAD_WADDR_W = clog2(SPAD_KB*128)``,
the largest burst ``MAXB = min(MAX_BURST_BEATS, 4096/BB)`` beats, the read
staging buffer depth ``RB_DEPTH`` and the W buffer depth ``WB_DEPTH``, and
``AQ_DEPTH = RD_BURSTS + 4`` allocation slots of the staging buffer:

* ``RB_DEPTH`` is ``RD_BURSTS x MAXB`` beats (one largest burst per read
  ID), at most 256 and at least ``max(2, MAXB)``, rounded up to a power of
  two;
* ``WB_DEPTH`` is ``WR_BURSTS x MAXB`` beats (one largest burst per write
  ID) with the same bounds.

The cap of 256 beats covers a 100-cycle read latency at one beat per cycle
plus one burst waiting for its drain (see "Throughput analysis (macrocell
target)" and "Read throughput in smallcell"). Illegal values stop
elaboration.

Buffer sizes and RAMs per configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read staging buffer and the W buffer are ``nh_rf_1r1w``: the ports,
timing and flop limit (4,096 bits) of ``nh_ram_1r1w``, with an
``nh_ram_1r1w`` (a RAM macro) above the limit; up to it, a flop register
file whose words are registers on their own gated clocks (no hold
multiplexer per bit) read through a one-hot AND-OR select into the read
register. In the smallcell that takes the staging buffer from about 21,400
cells (the wrapper's flop array behind a binary 64:1 read multiplexer) to
about 7,700 and the W buffer from about 12,600 to about 4,600. The drain
queue of the staging buffer, the tag and DIR 2 beat FIFOs of
``nh_dma_wbld``, the data and tail FIFOs of ``nh_dma_lanes``, the
filled-burst queue of ``nh_dma_wr`` and the word and row address FIFOs of
the keep-list reader are ``nh_fifo_rf``, the register-file form of
``nh_fifo_flop`` (same ports and timing: gated entry clocks, a one-hot head
pointer), checked by the same checker. Sizes:

========================= ======================= =======================
Buffer                    macrocell               smallcell
========================= ======================= =======================
Largest burst (``MAXB``)  128 beats (4 KiB)       16 beats (128 bytes)
Read staging buffer       256 x 256 bits, RAM     64 x 64 bits (4,096
                          (two 128-beat bursts)   bits), flop register
                                                  file (four 16-beat
                                                  bursts)
W buffer                  256 x 288 bits, RAM     32 x 72 bits (2,304
                          (two 128-beat bursts)   bits), flop register
                                                  file (two 16-beat
                                                  bursts)
Staging allocation slots  20 (flops)              8 (flops)
RAMs of the DMA           2                       none
========================= ======================= =======================

Every other array of the DMA (burst contexts, queues, FIFOs, timers) is
flops. The DMA therefore adds no RAM to the smallcell, for which the
customer's requirements ("Configurations") allow only eight RAMs: four
scratchpad banks, the importance table, two selector FIFOs and the function
table.
The macrocell has the two DMA RAMs above.

Both buffers must hold one burst of the largest size: the W buffer because
a burst's AW is issued only when all its data is buffered, the staging
buffer because a read burst's data is written only when its last beat has
arrived without an error. The burst cap bounds that size: with the burst
split rule of :doc:`../descriptors` alone (``MAX_LEN`` up to 255, bursts up
to 4 KiB) a smallcell burst could be 256 beats of 8 bytes and both buffers
would be 2 KiB RAMs. With ``MAX_BURST_BEATS`` 16 the staging buffer holds
one full-length burst for each of the four read IDs and the W buffer one
for each of the two write IDs.

Channels
--------

Command queue and checks
~~~~~~~~~~~~~~~~~~~~~~~~

Each channel has a one-entry queue in front of its active descriptor (the
walk's registers): one descriptor waits while another is walked, so the
next one is at the queue head when the active one completes. ``cmd_ready``
is a flop: high while the queue has room after the cycle's push and pop,
low from the cycle after ``abort_req`` is seen. The descriptor is checked
when it enters the queue; ``DESC_ERR`` is the result of any of:

* ``ROW_BYTES``, ``ROWS`` or ``PLANES`` zero;
* ``DIR`` 3;
* any halo field (``w12``, ``w13``) nonzero with ``DIR`` other than 0, or
  with ``GATHER``;
* ``GATHER`` with ``DIR`` other than 0, ``SCATTER`` with ``DIR`` other
  than 1, ``GATHER`` and ``SCATTER`` together, or either without both
  ``KL_EN`` and ``KL_TOKENS`` (header word 1);
* ``KL_TOKENS`` or ``KL_HEADS`` without ``KL_EN``; ``KL_TOKENS`` without
  ``GATHER`` or ``SCATTER`` (a plain transfer has no use for the token
  list);
* ``KL_HEADS`` with ``PLANES`` above 16;
* ``WINDOW`` without ``GATHER`` or ``SCATTER``, or with ``NUM`` (``w14``
  bits 31:16) zero; ``w14`` nonzero without ``WINDOW``;
* a nonzero reserved field: ``w2[7]``, ``w2[31:24]``, ``w4[31:8]``,
  ``w7[31:16]``, ``w15``.

``KL_EN`` alone (neither ``KL_TOKENS`` nor ``KL_HEADS``) names a slot for
the command processor's ordering only: the channel reads nothing from it.
Header word 1 bits 31:7 are checked by the command processor, not here.

A descriptor with ``DESC_ERR`` moves nothing; it completes in order with
status ``DESC_ERR`` and one ``NH_FLT_DESC`` event whose info field is the
40-bit ``MEM`` field. ``CHAN`` is not checked (the command processor routes
by it), and neither are the header words. Scratchpad addresses and
scratchpad strides are taken modulo the scratchpad size; memory addresses
are 40 bits and the memory strides are unsigned 32-bit values, sums taken
modulo 2^40.

Walk order
~~~~~~~~~~

For each plane ``z`` in order, the channel visits the destination rows of
the plane in order: ``PAD_TOP`` pad rows, ``ROWS`` data rows, ``PAD_BOTTOM``
pad rows (the pads exist only for DIR 0). For a pad row it issues one fill
operation of ``PAD_LEFT + ROW_BYTES + PAD_RIGHT`` bytes at the row's first
byte. For a data row it issues, in this order, a fill of ``PAD_LEFT`` bytes
(if nonzero), the row's bursts, and a fill of ``PAD_RIGHT`` bytes (if
nonzero). Addresses follow :doc:`../descriptors`: the data of row ``y`` of
plane ``z`` lands at ``SPAD + z*spad_plane_stride + (PAD_TOP +
y)*spad_row_stride + PAD_LEFT``, and each pad row starts at ``SPAD +
z*spad_plane_stride + r*spad_row_stride`` for its destination row ``r``.
The walk keeps the next row's and the next plane's start addresses in
registers, so a data row without pads follows the previous one without a
gap: one burst per cycle across row and plane boundaries.

Burst split
~~~~~~~~~~~

The memory side of each data row (for DIR 2 the source scratchpad side) is
split on its own, as :doc:`../descriptors` states: the row's first burst
starts at the row's first byte rounded down to a beat; every burst ends at
the first of the row's end, ``min(MAX_LEN + 1, MAX_BURST_BEATS)`` beats
and the next 4 KiB boundary; the next burst starts at the next beat. The
limit ``min(MAX_LEN + 1, MAX_BURST_BEATS)`` is computed once when the
descriptor becomes active (one compare before the walk's register), so the
burst walk compares only the row's remaining beats, the limit and the beats
left in the 4 KiB page. Every burst carries:

* ``AxADDR``: the beat-aligned start (AxLEN = beats - 1);
* the first valid byte of its first beat (the row's start offset in the
  row's first burst, else 0) and the last valid byte of its last beat (the
  row's end offset in the row's last burst, else ``BB - 1``);
* the scratchpad byte address of byte 0 of its first beat (on the
  scratchpad side of the transfer), from which every beat's scratchpad
  address follows by adding ``BB`` per beat;
* its sequence number in the descriptor (12 bits, counting bursts in walk
  order).

DIR 0 bursts go to the AR arbiter; DIR 1 and DIR 2 bursts go through a
round-robin arbiter over the channels to the builder.

Retirement and status
~~~~~~~~~~~~~~~~~~~~~

A channel works on one descriptor at a time and counts what it has
outstanding: bursts (from the hand-over of the burst until its last R beat
has been pushed to the lane issuer, its B, or its timeout), fill operations
(until the last word group of the operation is granted) and read-path
writes of the channel still in the lane issuer's FIFOs or issue register.
When the walk is done and all three counts are zero the descriptor
completes: ``cpl_valid`` pulses with the status two cycles after the counts
reach zero (three cycles after the last burst event). A
completion therefore means that every scratchpad write of the descriptor
has been granted by the scratchpad and every AXI write has its B.

Failures are reported to the channel with the failing burst's sequence
number. The channel keeps the one that comes first in burst order (the
lowest sequence number, compared modulo 2^12); once it holds a failure it
issues no further burst or fill of the descriptor, waits for what is
outstanding, and completes with that status. Bursts after the failing one
may therefore have been issued and written, as :doc:`../descriptors` allows.

======================= ================================= ====================
Status                  Cause                             Fault source
======================= ================================= ====================
``AXI_SLVERR``          RRESP or BRESP SLVERR             ``DMA_RD`` (DIR 0),
                                                          ``DMA_WR`` (DIR 1)
``AXI_DECERR``          RRESP or BRESP DECERR             as SLVERR
``AXI_TIMEOUT``         response timer expired            ``DMA_TIMEOUT``
``POISON``              a scratchpad read of the          ``POISON``
                        descriptor returned poisoned data
                        (a keep-list word included)
``DESC_ERR``            descriptor check, keep-list       ``DESC``
                        ``COUNT`` above ``ROWS``, index
                        at or above ``ROWS`` or not
                        ascending
======================= ================================= ====================

Each failed descriptor raises exactly one fault event, with ``flt_job``
the header JOB field and ``flt_info`` the ``AxADDR`` of the first failing
burst in burst order (for DIR 2 the beat-aligned source scratchpad address
of that burst; for ``DESC_ERR`` the ``MEM`` field): when it completes, or,
when an abort drops it, as it is dropped (see "Abort"). The four channels'
events leave one per cycle through a round-robin arbiter and an output
register; a channel with an event waiting does not complete its next
failing descriptor until the event has left.

``busy`` is high while the queue holds a descriptor or one is active;
``progress`` pulses when a burst or fill operation is handed over or a
burst or fill operation completes.

Keep lists: gather, scatter and head mask
-----------------------------------------

A descriptor with ``KL_EN`` and ``KL_TOKENS`` or ``KL_HEADS`` reads keep-list
slot ``KL_SLOT`` (:doc:`../descriptors`, "Keep-list slots"). The slot's
scratchpad byte address is ``kl_base + (KL_SLOT << kl_shift)`` (registers
KL_BASE and KL_SHIFT, sampled when the descriptor becomes active), modulo the
scratchpad size. The keep-list reader ``nh_dma_klist`` reads the slot with
single-word reads through the DMA's own scratchpad client (lane 0 of the
lane issuer, a fourth round-robin source after the R path, fill groups and
builder reads); the responses are recognized by their fixed latency
(``NH_SPAD_RD_LAT`` after the grant) and never reach the builder.

One reader serves the four channels, one keep-list descriptor at a time
(the attention use runs one gather at a time). A channel whose queue head
is a keep-list descriptor (without a descriptor error) requests the
reader; a free reader is granted round robin to one requester, which takes
its descriptor in the first cycle of the grant and starts the reader with
the descriptor's fields. The reader is free again in the cycle after it
has started, its owner's walk has ended and it is idle (every read it
issued has returned); an abort frees it. Meanwhile another channel's
keep-list descriptor waits at its queue head, and so does everything
queued behind it on that channel; plain transfers of the other channels
go on. The slot header, the row addresses and the poisoned word's address
are seen by the owner only. The grant adds one cycle to the start of a
keep-list descriptor when the reader is free, and the rest of the owner's
walk when it is not.

Header. Before the walk starts, the reader reads word 0 of the slot
(``COUNT`` bytes 0..1, ``HEAD_MASK`` bytes 2..3); no burst and no fill of
the descriptor is issued before it returns (about 10 cycles when the lanes
are free). Then:

* a poisoned header word fails the descriptor with ``POISON`` and nothing
  is moved;
* with ``GATHER`` or ``SCATTER``, a ``COUNT`` above ``ROWS`` fails it with
  ``DESC_ERR`` and nothing is moved (such a list cannot be strictly
  ascending below ``ROWS``);
* with ``GATHER`` or ``SCATTER`` the entries moved are ``j = 0 ..
  COUNT-1``, or with ``WINDOW`` the entries ``FIRST <= j < min(FIRST + NUM,
  COUNT)``: their number is computed in the cycle after the header arrives
  (``hdr_valid`` follows the response by two cycles); if it is 0
  (``COUNT`` 0, or ``FIRST >= COUNT``), nothing is moved and the
  descriptor completes OK;
* with ``KL_HEADS``, planes ``z`` whose ``HEAD_MASK`` bit is clear are
  skipped; if no plane below ``PLANES`` is kept, nothing is moved and the
  descriptor completes OK.

Rows. With ``GATHER`` (DIR 0) or ``SCATTER`` (DIR 1) the row loop of every
kept plane runs over the moved entries ``j`` (all ``COUNT``, or the
window's ``FIRST ..``): the memory side of the row of entry ``j`` is ``MEM
+ z*mem_plane_stride + i_j*mem_row_stride`` and the scratchpad side is the
dense ``SPAD + z*spad_plane_stride + (j - FIRST)*spad_row_stride``
(``FIRST`` is 0 without ``WINDOW``), the scratchpad walk of a 3-D transfer
with as many rows as entries moved. Each row is split into bursts by the
burst split rule like a 3-D row (any alignment, 4 KiB splits). The list is
read again for each kept plane.

Index words. Word ``w`` of the slot (``w >= 1``) holds the indices
``4(w-1) .. 4(w-1)+3``; entry ``j`` is in word ``1 + floor(j/4)``. A pass
starts at entry ``S``: ``S = FIRST - 1`` with ``WINDOW`` and ``FIRST > 0``
(the predecessor entry of the window, read for the order check below),
else ``S = FIRST`` (0 without ``WINDOW``); the entries before ``S`` are
never read. It reads the words from that of entry ``S`` to that of the
last moved entry, ``ceil((S mod 4 + n + FIRST - S) / 4)`` words for ``n``
moved entries (one word more than without the predecessor when ``FIRST``
is a multiple of 4), and the unpacker starts at position ``S mod 4`` of the
first word. The predecessor takes one unpack cycle per pass and moves no
row: it only loads the compare register of the order check. The reader keeps up to four words read
ahead (in flight or buffered) and unpacks one index per cycle into the row
address stages.

Row addresses. The moved indices of a pass are strictly ascending, so the
reader needs no multiplier: stage U registers the index gap ``g = i_j -
i_prev`` (``i_prev`` the previous moved index of the pass; for the first
moved entry of a pass ``g = i_j`` and the start is the kept plane's memory
base) with the checks; stage G is a shift-and-add accumulator that starts
from the previous row's address and, one gap bit per cycle from bit 0,
adds the row stride shifted left by the bit's position when the bit is
set. The address is pushed into a four-entry row address FIFO in the cycle
of the gap's highest set bit, so a row takes ``max(1, bit length of g)``
cycles: one per cycle for consecutive indices, two for gaps of 2 or 3, and
at most 16 (the first row of a pass whose first index is large, or a
sparse list). A failed index (below) takes one cycle and leaves the
accumulator unchanged. The walk reads the FIFO when it loads a data row,
so the address arithmetic is never on the burst-issue path, and a row
whose address is in the FIFO loads in the cycle after the previous row's
last burst: bursts of successive rows issue back to back, one per cycle,
as long as the reader keeps ahead (four words give sixteen rows of
look-ahead against a refill latency of about ten cycles).

Index checks. An index at or above ``ROWS``, or not above the previous
index of the same list pass, is a ``DESC_ERR``; an index taken from a
poisoned word is a ``POISON``. The previous index of the first moved entry
is list entry ``FIRST - 1`` with ``WINDOW`` and ``FIRST > 0``; without
``WINDOW``, or with ``FIRST`` 0, the first moved entry has no predecessor
and only the ``ROWS`` check applies to it. Only moved entries are checked
against ``ROWS``; the predecessor is only compared with (an entry at or
above ``ROWS`` there makes the first entry fail one of the two checks), and
a predecessor taken from a poisoned word makes the first moved entry a
``POISON`` (the poisoned word's address). The failure travels
with the row address, so the walk finds it when it loads that row, before
any burst of the row: it reports the failure with the sequence number that
the row's first burst would have had and ends the walk. Rows before it may
have been moved, and bursts already issued complete; the descriptor
completes with the first failure in descriptor order (an earlier burst's
SLVERR, DECERR or time-out wins over a later row's keep-list failure). The
fault event's info field is the ``MEM`` field for ``DESC_ERR`` and the
scratchpad byte address of the poisoned word for ``POISON`` of a keep-list
word.

Window. ``WINDOW`` (with ``GATHER`` or ``SCATTER``) takes ``FIRST`` and
``NUM`` from ``w14``; the descriptor checks above refuse it on other
transfers and with ``NUM`` zero. With ``FIRST > 0`` and at least one entry
moved, the window's first entry must be strictly greater than list entry
``FIRST - 1``, so that the windows ``FIRST = 0, N, 2N, ...`` of one list
together find a descent or a repetition anywhere in it, at a window
boundary included. A first entry that is not is a ``DESC_ERR`` exactly as
a non-ascending pair inside the window (the same fault event, info field
``MEM``): the failure travels with the window's first row of the first
kept plane, so the walk ends before any burst or scratchpad write of the
window is issued and nothing of the window is transferred in any plane.
(A non-ascending pair inside the window fails at a later row: the rows
before it have been moved, in the first kept plane only.) With ``FIRST``
0, ``FIRST >= COUNT`` or a poisoned header, entry ``FIRST - 1`` is not
read. ``COUNT`` above ``ROWS`` is checked on the
header before the window is applied, so it is a ``DESC_ERR`` even when the
window moves nothing. A window combines with ``KL_HEADS`` as a plain gather
does: the same window of rows in every kept plane.

Head mask. With ``KL_HEADS`` (any direction, with or without gather or
scatter) plane ``z`` is skipped when bit ``z`` of ``HEAD_MASK`` is clear:
no burst, no fill (halo rows included) and no scratchpad access of the
plane; kept planes keep their 3-D addresses. The walk passes a masked plane
in one cycle (its plane base registers step by one plane stride); it does so
while the rows of the previous kept plane are still being walked, and
waits only if the last row of a plane is reached before the next kept plane
has been found (at most one cycle per skipped plane). A masked first plane
is passed before the first row.

Throughput. A gather row of 1 KiB in macrocell is one 32-beat burst, so
the list needs one index per 32 cycles; the accumulator's worst case (16
cycles per row) stays below that, and the macrocell target (1,024 rows of
1 KiB from 2,048 keeps, gaps of a few rows) is bound by the same read IDs
and staging analysis as a 3-D read ("Throughput analysis"). In smallcell a
row of one burst needs one index per cycle on the issue side, which the
four-word look-ahead sustains for consecutive indices while the lanes grant
a keep-list read at least every fourth cycle; a row of ``b`` beats is
limited by the R channel to one per ``b`` cycles, so gaps below ``2^b``
cost nothing, and only lists sparser than that issue at one row per bit
length of the gap.

Abort clears the reader and frees it; its reads still in flight are
ignored and count in the reads in flight that hold ``quiesced`` low.

Halo padding
------------

Fill operations (scratchpad byte address, byte count up to 3 x 65535, pad
byte) go from the channels, round robin, to ``nh_dma_fill``. It writes the
range as groups of up to ``DMA_LANES`` consecutive words per cycle, the
first and last words with byte masks; every byte is written with
``PAD_BYTE`` and nothing is read from memory. Pad bytes and data bytes of
one word are disjoint, so the scratchpad's read-modify-write merges them in
any order. A pad write is granted like any DMA write.

Read path (DIR 0)
-----------------

AR arbitration and read IDs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The AR arbiter serves the four channels and the command processor port
round robin, one grant per cycle, into the AR output register. A channel's
request is eligible while a read ID is free: the lowest free of
``0..RD_BURSTS-1``. The command processor's reads use ID ``RD_BURSTS``. At
the grant the ID is marked busy and its context written (channel, first
and last valid byte, scratchpad address, sequence number, ``AxADDR``). An
ID is free again only when its last R beat has been received, also after a
timeout. No new AR is loaded while ``abort_req`` is high; an AR already in
the output register stays valid until accepted, as AXI requires.

Read staging
~~~~~~~~~~~~

A failed read burst writes none of its data (:doc:`../descriptors`), and a
subordinate may report SLVERR or DECERR on any beat, so no beat of a burst
is written to the scratchpad before the burst's last beat has arrived. At
the AR grant a channel burst reserves ``ARLEN + 1`` beats of the staging
buffer (a ring, allocated in grant order) and an allocation slot; a
channel's request is eligible only while both are available. The grant
writes the burst's staging base and slot into its read-ID context.

``RREADY`` is a flop and high from the first cycle after reset: every beat
has its entry. An accepted beat is registered (stage 0) and looked up by
RID (stage A: context, drop decision); a beat that is not dropped is
written to the staging buffer at the burst's next entry. The last beat of
a burst that has not timed out queues the burst in the drain queue, as a
drain with its context (staging base, length, channel, first and last
valid byte, scratchpad address) or, if any beat failed, as a discard. The
drain reader takes the queue in order and reads one beat per cycle while
the lane issuer's FIFOs have room for every beat in flight (stage D0:
address, byte-valid mask from the first and last valid bytes, destination
address ``p`` of the beat's byte 0; stage D1: RAM data). A discard takes
one cycle and writes nothing. Staging space returns in allocation order:
a slot is released when its drain has read its last beat, when its
discard is taken, when its burst times out (late beats are not written),
or at its last beat during an abort; the oldest slot, once released,
frees its beats.

R routing and realignment
~~~~~~~~~~~~~~~~~~~~~~~~~

Drained beats are registered (stage AB) with a DIR 2 beat of the builder
when no drained beat is present, and realigned (stage B):

* The beat is shifted left by ``o = p mod 8`` bytes into ``DMA_LANES + 1``
  word slots; slot ``i`` is scratchpad word ``floor(p/8) + i``. Its byte
  mask is shifted the same way.
* Slot 0 is merged with the burst's carry word: the bytes of the previous
  beat of the same burst that fell into this word.
* Slots ``0..DMA_LANES-1`` form one group of up to ``DMA_LANES`` word
  writes; a lane whose mask is zero is left out. A mask other than
  ``8'hFF`` is a partial write (read-modify-write in the scratchpad).
* Slot ``DMA_LANES`` becomes the burst's new carry word, or, on the
  burst's last beat, a tail word that goes to the tail FIFO.

Bursts are drained one after another, so there is one carry word for the
drained burst and one for DIR 2 beats. R beats of different bursts may
arrive in any order and interleaved; each burst is written in beat order
once it is complete. The staging buffer holds whole bursts, it does not
reorder beats across bursts.

Lane issue
~~~~~~~~~~

``nh_dma_lanes`` presents one registered group on the DMA client port. Each
lane drops its request when granted; the next group loads in the cycle the
last pending lane is granted. A lane that waits keeps its request stable.
Sources, round robin: the R path (the head of the data FIFO, with the head
of the tail FIFO placed in the lowest lane the group leaves free, or the
tail word alone when the data FIFO is empty), fill groups, and read groups
of the builder. Both FIFOs hold eight entries. The drain reader issues a
beat only while both FIFOs have more free entries than beats that can
still reach them (the beat in D1, the beat in stage AB and a DIR 2 beat
taken in this cycle), so no push is ever refused; a full FIFO holds the
drain, never ``RREADY``.

Read errors
~~~~~~~~~~~

A beat with RRESP SLVERR or DECERR, every later beat of the same burst, all
beats of a burst that has timed out, and every beat during an abort are
dropped in stage A: they are not staged. A burst with a failed beat is
discarded at its last beat, so the beats staged before the failure are
never written either. The first errored beat of a burst reports the error
with the burst's sequence number.

Scratchpad to scratchpad (DIR 2)
--------------------------------

A DIR 2 burst is read from the source by the builder as if it were a
memory burst (beats aligned to ``BB`` on the source address) and each
assembled beat is handed to the R path with its destination address and
byte mask. The R path takes a DIR 2 beat only in a cycle without an R beat
in stage 0, so DIR 2 copies yield to AXI read data. A beat that holds a
byte of a poisoned word writes nothing (its mask is cleared) and the
descriptor completes with ``POISON``.

Write path (DIR 1)
------------------

Builder
~~~~~~~

``nh_dma_wbld`` takes one burst at a time. A DIR 1 burst is taken only when
the W buffer has room for all its beats and the queue of filled bursts has
a slot; both are reserved at intake. For each beat it reads the scratchpad
words that hold the beat's valid bytes: lane ``i`` reads word ``i`` of the
beat's ``DMA_LANES + 1`` word slots, and lane 0 reads slot ``DMA_LANES``
when slot 0 is not needed; a beat that needs all ``DMA_LANES + 1`` words
(a full beat at a misaligned scratchpad address) takes a second read group.
Read groups complete in issue order, so the data returns in order
(``NH_SPAD_RD_LAT`` after each grant, no back-pressure) and a tag FIFO of
eight entries names the beat and slots of each group. The assembled slots
are shifted right by the scratchpad offset to the beat's memory alignment;
``WSTRB`` is the beat's byte-valid mask. The builder delivers at most one
beat per cycle and, for misaligned full beats, one beat per two cycles.

Poison: a beat that takes any byte from a word returned with
``rsp_poison`` is written to the W buffer with ``WSTRB`` all zero (its data
is sent but not written to memory), the rest of the burst is sent
normally, and the descriptor completes with ``POISON``.

W buffer
~~~~~~~~

``WB_DEPTH`` beats of ``AXI_DATA_W + BB`` bits in ``nh_rf_1r1w`` (256 x 288
bits, a RAM, in macrocell; 32 x 72 bits, a flop register file, in
smallcell), written in
burst order and read in the same order. In both configurations it holds
two bursts of the largest size (128 beats in macrocell, 16 in smallcell),
so one burst can be sent while the next is read from the scratchpad. A
burst's AW is requested only when its last beat is in the buffer, so W
never waits inside a burst. Space is returned beat by beat as the W sender
reads the buffer.

AW, W and B
~~~~~~~~~~~

The AW arbiter alternates round robin between the head of the filled-burst
queue (needing a free write ID, the lowest of ``0..WR_BURSTS-1``) and the
command processor's write (ID ``WR_BURSTS``). Channels are arbitrated round
robin at the builder input, so the AW order of DMA bursts is the order in
which their data was built. At the AW handshake the burst's beat count
enters the W order FIFO; the W sender reads beats in that order from the W
buffer, or from the command processor's two-beat hold register, through a
one-cycle read stage into the W output register with one skid entry (one
beat per cycle while ``WREADY`` is high). ``BREADY`` is always high. A B
frees its ID and, for a DMA burst, completes the burst; BRESP SLVERR or
DECERR reports an error for the burst's descriptor.

Response timers
---------------

``nh_dma_tmr`` stamps each ID with a free-running cycle count at its AR or
AW handshake and scans one ID per cycle; an ID still waiting for its last
R beat or its B whose age has reached ``axi_timeout`` is reported (0
disables the timers). The report comes at most ``RD_BURSTS + 4`` (reads) or
``WR_BURSTS + 4`` (writes) cycles after the limit. The burst fails with
``AXI_TIMEOUT``, its channel no longer waits for it, and its ID stays
allocated until the response arrives; late beats or the late B of the burst
are dropped. A report is ignored in a cycle in which a beat or B of the
same ID is being processed and repeats on the next scan.

Command processor port
----------------------

``cp_rd_ready`` and ``cp_wr_ready`` are flops, high when the port has no
request held and no burst outstanding (one read and one write at most).
An accepted read is held until the AR arbiter grants it; its R beats
appear on ``cp_rd_data_*`` one cycle after the R handshake (stage 0), with
their RRESP. An accepted write is held with its data until the AW arbiter
grants it and its beats are sent; the B appears on ``cp_wr_resp_*``. A
timed-out read is answered with one ``cp_rd_data_valid`` beat with
``cp_rd_data_last`` and SLVERR, a timed-out write with ``cp_wr_resp``
SLVERR; late responses of that ID are dropped. While ``abort_req`` is high
the port accepts nothing; a request accepted but not yet granted when
``abort_req`` rises is dropped without an answer, and responses of issued
requests are delivered.

Abort
-----

While ``abort_req`` is high:

* no command is accepted (``cmd_ready`` low from the next cycle); queues,
  walks, fill operations, builder state and the lane issuer's FIFOs are
  emptied; no new AR or AW is loaded;
* from the cycle after ``abort_req`` is seen no scratchpad write is
  presented (a write granted in the first cycle of the abort may land);
* every W beat still owed for an accepted AW is sent; every beat loaded
  into the W output register from the first abort cycle on has ``WSTRB``
  zero (a beat already presented on W keeps its payload until accepted, as
  AXI requires);
* R beats and B responses are accepted and dropped (DMA bursts): no beat
  is staged, the drain queue is emptied without reading, staged bursts are
  never written, and read responses of the scratchpad that are still due
  are ignored;
* once every W beat owed has been sent, the W buffer and the filled-burst
  queue are emptied; a burst waiting at the builder input is dropped;
* a channel whose active descriptor (one that passed its check) is dropped
  keeps the failures reported to it up to the abort's first cycle (the data
  paths' reports are registered, so those of the first cycle belong to
  bursts that failed before the abort) and ignores every later one; two
  cycles later, when those reports have been merged, it raises the event of
  the first of them in burst order, if there is one, as it would have at
  completion. A poisoned beat is reported when the builder delivers it (to
  the W buffer with ``WSTRB`` zero, or to the R path for DIR 2), so a beat
  built before the abort gives the ``POISON`` event whether or not its
  burst's AW was issued. The channel takes no descriptor meanwhile, and it
  does not count as idle for ``quiesced`` while that decision is pending or
  any event of it waits for the arbiter, so the event reaches the fault
  manager before the abort's drain ends. A descriptor without a failure, or
  with ``DESC_ERR``, raises nothing when dropped.

``quiesced`` (the same value on all four engine bits) rises when the
channels are idle, no read or write ID is allocated (every burst has its
last R beat or its B, the command processor port included), no W beat is
owed, the staging buffer has no allocated slot and an empty drain queue,
the W buffer, the filled-burst queue, the builder, the fill writer and the
lane issuer's FIFOs are empty, and no scratchpad read is in flight. A timed-out
burst whose response never comes keeps ``quiesced`` low; the command
processor's quiesce limit handles that case. Completions are not raised
during an abort. When ``abort_req`` falls the unit is idle with empty
queues and ``quiesced`` falls one cycle later.

Latency
-------

Descriptor handshake to the first ``ARVALID``: 7 cycles (queue, two setup
cycles, first row, burst register, AR arbiter register). A burst's last R
handshake to the scratchpad request of its first beat: 6 cycles (R
register, stage A into the drain queue, D0, D1, stage AB and B into the
FIFO, issue register), then one beat per cycle; a burst of ``n`` beats
reaches the scratchpad about ``n + 6`` cycles after its first R beat in
order. A burst's last beat in stage AB to the channel's count: 2 cycles.
Keep-list descriptors add the reader's grant (one cycle when it is free),
the slot header read before the first row (the lane issuer's grant,
``NH_SPAD_RD_LAT`` and two cycles: about 9 to 11 cycles with free lanes)
and, for a gather or scatter, the first index word (the same again plus the
two address stages and one cycle per bit of the first index above bit 0)
before the first burst. DIR 1: burst intake
to the first read group 2 cycles; a burst's AW follows its last beat in the
W buffer by 2 cycles; the first W beat follows the AW handshake by 3
cycles.

Throughput analysis (macrocell target)
--------------------------------------

The target (:doc:`../interfaces` configuration macrocell: 256-bit AXI,
``RD_BURSTS`` 16) is one channel reading at least 64 KiB in 256-byte rows
at a non-contiguous stride from an unaligned start, with a 100-cycle
memory latency and no R back-pressure, measured as R beats over the cycles
from the first AR to the last R beat; it must reach 90%.

* Bursts: a 256-byte row from an unaligned start covers 9 beats (8 when
  aligned). With ``MAX_LEN`` at least 8 a row is one burst, or two when it
  crosses a 4 KiB boundary. The walk produces one burst per cycle across
  rows and planes, and the AR arbiter issues one AR per cycle.
* IDs: a read ID is held from its grant to its last beat, about 100 + 9
  cycles. At one beat per cycle the bursts in flight needed are
  (100 + 9) / 9, about 12.1, below the 16 IDs, so once the first data
  returns the R channel never waits for an AR.
* Staging: a burst's staging space is held from its grant until its last
  beat is drained, about 100 + 9 + 9 + 6 cycles, that is about 124 beats
  at one beat per cycle, below the 256 entries (16 bursts of 9 beats need
  144); ``RREADY`` is never low.
* Scratchpad writes: a row of 256 bytes touches 32 or 33 destination
  words. With 9 beats per row there are 36 lane slots, so the data groups
  and the one tail word per burst fit in the lanes at one beat per cycle.
  With 8 beats per row and an unaligned destination, 33 words meet 32 slots:
  the tail FIFO absorbs the excess, the drain waits about once per 33
  beats and the staging buffer absorbs the delay. Rare bank conflicts between the lanes of one group
  (the bank mapping spreads consecutive words) hold one group for a cycle;
  the eight-entry FIFOs absorb them.
* Result: the only loss is the first latency, so the ratio is
  ``N / (N + 100 + c)`` for ``N`` beats, with ``c`` a few cycles of pipeline
  fill. For 64 KiB from an unaligned start (``N`` = 2,304 beats) this is
  about 95.8%.

The unit bench's ``test_dma_throughput`` (macrocell: 16 planes x 16 rows
of 256 bytes, memory start 5 bytes past a beat, row stride 384, plane
stride 16 x 384 + 1024, ``MAX_LEN`` 255, 100-cycle latency, bursts answered
in order, no stalls) and the top-level ``test_dma_target`` measure this
ratio, print it and fail below 90% (:doc:`../testplan_units`,
:doc:`../testplan`).

Read throughput in smallcell
----------------------------

The smallcell has no throughput target; its bursts are capped at 16 beats
of 8 bytes, it has four read IDs and 64 entries of staging. At memory
latency ``L`` and no back-pressure:

* IDs: a read ID is held from its grant to its last beat, about ``L + 19``
  cycles for a 16-beat burst, so the four IDs carry at most 64 beats per
  ``L + 19`` cycles.
* Staging: a burst holds its 16 entries from its grant until its drain has
  read its last beat, about ``L + 38`` cycles (latency, 16 beats, 16 drain
  cycles, pipeline). At steady state one burst is being drained while
  three are on the bus, so the 64 entries allow about ``64 / (L + 38)`` of
  the R cycles; this is the tighter bound. Four bursts are in flight
  whenever no burst is waiting for its drain.
* Short bursts: a row that does not start on a beat ends with a short
  burst (a 256-byte row 5 bytes past a beat is 16 + 16 + 1 beats), which
  holds an ID and a staging slot for a whole latency.

By this analysis a 100-cycle latency leaves the smallcell at about 64
beats per 138 cycles, under half the R cycles; full rate there would
need about 140 staging entries (a RAM in smallcell) and more read IDs. No
test of the suite measures the smallcell's read throughput.

Other throughput: DIR 1 is limited by the builder to one beat per cycle
(aligned scratchpad source) or one beat per two cycles (misaligned full
beats); DIR 2 likewise, and it yields to AXI read data in the R path. A
descriptor's setup and drain cost a few cycles plus the last response, so
short descriptors on one channel do not overlap.

Checker
-------

``nh_dma_chk`` (bound by ``nh_dma_binds`` together with the AXI4 protocol
checker on the ``m_axi_*`` port) asserts: no command accepted, no new AR or
AW, no scratchpad write and zero ``WSTRB`` on newly presented W beats once
``abort_req`` has been seen; ``quiesced`` only during abort and equal on all
engines; no completion after abort is seen; AR and AW payload stable while
waiting, within 4 KiB, beat aligned and with IDs inside their pools; DMA
bursts on AR and AW (IDs below the command processor's) and in the builder
register (DIR 2 included) of at most ``MAX_BURST_BEATS`` beats; one-hot grants
of the AR, builder and fault-event arbiters; a read ID allocated only when
free; staging room and an allocation slot for every granted read burst, and
``RREADY`` high after reset; no push into a full data or tail FIFO; a pending
lane request stable until granted and never a write with an empty mask; the
shared keep-list reader's owner one-hot, granted only to a requester of a
free reader, never passed from one channel to another without being freed,
and the reader started only by its owner, in the first cycle of the grant;
legal completion statuses and fault sources. Cover points: a group of all
lanes, an abort that reaches quiesce, an AR stall, read and write bursts of
exactly ``MAX_BURST_BEATS`` beats, and a channel waiting for the reader
while another owns it.

``nh_dma_klist_chk`` (bound to the ``nh_dma_klist``) asserts that a
keep-list word read stays requested with a stable address until accepted,
that the words in flight and buffered never exceed the look-ahead and the
rows in the address pipeline and row FIFO never exceed its depth, that a
row is popped only when present and that an idle reader has no read in
flight; it covers a full look-ahead and a failed row. ``nh_dma_walk_chk``
(bound to every ``nh_dma_walk``) asserts that with a head mask the walk
never crosses into a masked plane, that a gather or scatter row is loaded
only from the row FIFO, that a keep-list failure ends the walk in the next
cycle, and that nothing is loaded while the slot header is awaited; it
covers a masked plane passed during a plane's rows and a keep-list failure.

Verification
------------

The unit bench (``dv/tests/unit/dma``: ``nh_dma`` with the real scratchpad,
both checkers bound, memory with random stalls, reordering and errors; its
tests in :doc:`../testplan_units`) and the top-level tests of
:doc:`../testplan` (``test_dma_random``, ``test_dma_target``,
``test_axi_errors``, ``test_axi_timeout``, ``test_abort_sw``,
``test_ecc_poison``) exercise the unit in the configurations each test
names, with the reference model's burst split at ``min(MAX_LEN + 1,
MAX_BURST_BEATS)``. The top-level gather tests (``test_gather_random``,
``test_gather_errors``, ``test_gather_abort``, ``test_gather_deadline``,
``test_select_gather_race``) and ``test_gather_target`` run keep-list
descriptors through the shared reader. ``test_dma_window`` (smallcell) runs
gather and scatter windows against the reference model; with the check of a
window's first entry against entry ``FIRST - 1`` (section "Window") its
three jobs whose entries before a window with ``FIRST > 0`` descend on
purpose (jobs 0xB3, 0xBA and 0xBB) now end with ``DESC_ERR`` and move
nothing, while the model and the test of this release expect OK, so the test
fails until both follow the rule; its nine other jobs complete OK as the
model expects (the memory that job 0xB3's scatter left unwritten is reported
again after every later job). With the split of ``nh_dma`` into
``nh_dma_ctl`` and ``nh_dma_dp`` and that check, the smallcell runs
``python3 dv/run_tests.py --config smallcell -k dma/ --no-pytest`` (15 unit
tests), ``-k test_dma`` (the unit tests again, ``test_dma_random`` and
``test_dma_window``), ``-k test_gather`` (4 tests) and ``-k
test_select_gather_race`` pass except ``test_dma_window``; the AXI and abort
tests were not run again after the split. Before the split, the smallcell
runs of the DMA, gather, AXI and abort tests passed, with ``test_vec_abort``
the one listed known failure among them. On the macrocell,
``test_dma_target`` measures 96.0% (2,448 R beats in 2,550 cycles) and
``test_gather_target`` 99.2% (32,768 R beats in 33,030 cycles), both above
90%; these two ran on the design before the error merge's keep-list
candidate register (a timing change with the same cycle behaviour) and were
not run again after it, nor after the split of ``nh_dma`` and the check of
the window's first entry. ``make lint`` and ``make elab`` check it inside the
two shipped configurations only (``MAX_BURST_BEATS`` 16 and 256); no target
builds it with other parameters. The block synthesis of the flow includes
the unit with the smallcell parameters (:doc:`../synthesis`).
