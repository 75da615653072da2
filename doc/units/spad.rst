Scratchpad (nh_spad)
====================

The scratchpad holds ``SPAD_KB`` KiB as ``SPAD_WORDS = SPAD_KB*128`` words of
64 data bits, each stored as a 72-bit Hsiao (72,64) SECDED code word, in
``SPAD_BANKS`` one-port banks. It serves the client lanes of
:doc:`../interfaces` ("Scratchpad client ports") and the internal scrubber,
and takes its control from the register file ("Scratchpad control"). This
page is the microarchitecture; the port list, widths and handshake rules are
those of :doc:`../interfaces` and are not repeated here except where this
page makes them precise.

Modules
-------

================= ==============================================================
Module            Function
================= ==============================================================
``nh_spad``       top: lane vectors, priorities, instances, fault job id
``nh_spad_arb``   request crossbar: per-bank ``nh_arb_prio_rr``, scrubber grant,
                  request multiplexer into each bank
``nh_spad_bank``  one bank: request register, ``nh_ram_sp`` of ROWS x 72 bits,
                  SECDED encode and decode, read-modify-write, forwarding,
                  error injection, stage-4 results
``nh_spad_rsp``   response crossbar: per-lane multiplexer over the banks and
                  the lane response registers
``nh_spad_evt``   per-bank ECC event queues (``nh_fifo_flop``, 4 entries), round
                  robin drain (``nh_arb_rr``), fault event port, ``ecc_sbe`` /
                  ``ecc_dbe`` pulses
``nh_spad_scrub`` scrub pointer, pacing counter, one scrub read in flight
``nh_spad_init``  zero sweep after reset, ``spad_init_done``
``nh_spad_inj``   error-injection request register and flip pattern
================= ==============================================================

Block diagram (one bank of SPAD_BANKS shown)::

   lanes: DMA OPA OPB VEC SEL          scrubber (nh_spad_scrub)
     |  c_req_*                          | scrub_req
     v                                   v
   +-----------------------------------------------+
   | nh_spad_arb: bank of each lane, per-bank      |<-- port_busy, read_busy
   | nh_arb_prio_rr, request multiplexer           |--> c_req_ready (grant)
   +-----------------------------------------------+
     | gnt_* (one access per bank and cycle)
     v
   +-----------------------------------------------+     nh_spad_init
   | nh_spad_bank: S1 request reg -> nh_ram_sp     |<--  (zero sweep)
   |   S2 RAM output reg -> S3 decode, forward,    |<--  nh_spad_inj
   |   merge -> S4 result, write-back -> S5        |     (armed flip)
   +-----------------------------------------------+
     | read result (S4)              | ECC event (S4)
     v                               v
   nh_spad_rsp: per-lane          nh_spad_evt: per-bank queues,
   multiplexer, response regs     drain, flt_*, ecc_sbe / ecc_dbe
     |
     v  c_rsp_* (grant + 5)

Common cells written for this unit: ``nh_ram_sp``, ``nh_ram_1r1w`` (RAM
wrappers; arrays above 4,096 bits are the platform macro mapping point, with
the behavioral model standing for the macro in simulation),
``nh_secded_enc`` and ``nh_secded_dec``. The code's column table is
``NH_SECDED_COLS`` in ``rtl/include/nh_secded.vh``.

Parameters and derived sizes
----------------------------

============== ========= ========= ============================================
Parameter      macrocell smallcell Meaning
============== ========= ========= ============================================
SPAD_KB        512       16        size in KiB, a power of two
SPAD_BANKS     16        4         banks, a power of two, at least 2
DMA_LANES      4         1         DMA lanes
OPA_LANES      4         1         operand A lanes
OPB_LANES      3         2         operand B lanes (B operands and the
                                   zero-point lane of the sequencer)
VEC_SP_LANES   4         1         vector unit lanes
============== ========= ========= ============================================

Derived: ``WADDR_W = log2(SPAD_WORDS)`` (16 / 11), ``B = log2(SPAD_BANKS)``
(4 / 2), ``ROWS = SPAD_WORDS / SPAD_BANKS`` words per bank (4,096 / 512),
``LANES = DMA_LANES + OPA_LANES + OPB_LANES + VEC_SP_LANES + 1`` (16 / 6).
Elaboration stops unless SPAD_KB and SPAD_BANKS are powers of two,
``ROWS >= SPAD_BANKS`` (the address fold needs ``WADDR_W >= 2B``) and every
client has at least one lane. Each bank is one ``nh_ram_sp`` of ROWS x 72
bits (294,912 bits in macrocell, 36,864 in smallcell: both map to SRAM
macros).

Lanes are numbered inside the unit in client order: DMA lanes first, then OPA,
OPB, VEC, and SEL last (macrocell: DMA 0..3, OPA 4..7, OPB 8..10, VEC 11..14,
SEL 15; smallcell: DMA 0, OPA 1, OPB 2..3, VEC 4, SEL 5). Lane ``l`` of client
``c`` has the priority ``spad_prio[2c+1:2c]`` of its client (``NH_SC_*``
order); bits 11:10 (the scrubber's field) are not used.

Address mapping
---------------

Word address ``a`` (byte address >> 3) is in bank
``a[B-1:0] ^ a[2B-1:B]`` at row ``a >> B``. The word address is rebuilt from
bank and row as ``{row, bank ^ row[B-1:0]}`` (used for fault events).

Pipeline
--------

A request granted in cycle ``t`` (the cycle where ``c_req_valid`` and
``c_req_ready`` are both high) moves through the bank as follows. Read data
is on ``c_rsp_*`` in cycle ``t + 5 = t + NH_SPAD_RD_LAT``.

======= ========= =================================================================
Cycle   Stage     Work
======= ========= =================================================================
t       grant     lane bank decode, per-bank arbitration, ``c_req_ready``; request
                  multiplexer; the granted request is registered into the bank
t+1     S1        RAM access: read, or encode (plus injection) and write of a full
                  write; the RAM samples address and data at the end of the cycle
t+2     S2        RAM output (``rdata``) valid; registered at the end of the cycle
t+3     S3        SECDED decode and correction, forwarding search, byte merge of a
                  partial write; result registered
t+4     S4        read data to the response crossbar; ECC event to the event
                  queue; write-back of a partial write (encode, injection, RAM
                  write); write-back of a corrected scrub word
t+5     S5 / out  lane response registers drive ``c_rsp_valid``, ``c_rsp_rdata``,
                  ``c_rsp_poison``; the bank keeps the S4 result one more cycle
                  (S5) for forwarding
======= ========= =================================================================

Every read answers exactly ``NH_SPAD_RD_LAT`` cycles after its grant,
whatever its bank and whatever the other lanes do, and the response path
has no back-pressure. So each lane's responses come back in the order of
its grants, and a client's responses come back in grant order across its
lanes too: reads granted in one cycle answer together in one cycle, reads
granted in different cycles answer in the order of those cycles. Writes
give no response; their effect is ordered per bank (see "Ordering and
forwarding").

Register stages from the grant cycle ``t`` to the response: the bank's
request register (end of ``t``), the RAM's output register (end of
``t+1``), the register in front of the decoder (end of ``t+2``), the S4
result register (end of ``t+3``) and the lane response register (end of
``t+4``).

Timing notes: ``c_req_ready`` is the grant itself, combinational from the
lanes' ``c_req_valid`` and ``c_req_addr`` and from registered bank state
(pointer, ``init_done``, ``port_busy``, ``read_busy``); a client must drive
its request from flops and take ``c_req_ready`` into flops. The grant cycle
holds a 4-bit XOR, a bank compare, the priority level search and round-robin
pick over the lanes, and an AND-OR multiplexer of about 90 bits per bank. The
RAM output is registered before the decoder; the decoder (XOR tree, 8-bit
syndrome compare, correction XOR) and the merge fill S3; the encoder and the
RAM input multiplexer fill S1 and S4. The response crossbar is an AND-OR
multiplexer over the banks per lane into the lane's response register.

RAM port schedule and read-modify-write
---------------------------------------

The bank's one RAM port is used in S1 by the access granted one cycle
earlier (read, partial-write read, scrub read, or full write), in S4 by a
write-back, and by the zero sweep during initialization (no grant then).

A write with ``c_req_wmask == 8'hFF`` is a full write: its code word is
written in S1. Any other mask (including ``8'h00``) is a partial write: it
reads the word in S1, corrects it in S3, replaces the enabled bytes, and
writes the re-encoded word in S4. The slot scheme for the second RAM cycle:

* A partial write granted in cycle ``t`` is in S3 in cycle ``t+3``; in that
  cycle the bank raises ``port_busy`` and grants nothing (no lane, no
  scrubber), so S1 is empty in cycle ``t+4`` and the write-back owns the
  port.
* A stream of partial writes to one bank is therefore granted in cycles
  ``t, t+1, t+2``, refused in ``t+3, t+4, t+5``, granted again from ``t+6``:
  two RAM cycles per partial write, half throughput, no bubble beyond that.
  In a mixed stream, reads and full writes take every cycle that no
  ``port_busy`` blocks.
* A partial write whose base word has a double-bit error (or whose forwarded
  base is poisoned) writes nothing: the word keeps its uncorrectable error
  and is still reported on later reads; the partial write raises a DBE event
  naming its client and address. A following full write clears the word.
* A partial write with a single-bit error writes back the corrected, merged
  word (the error is repaired) and raises an SBE event.

Ordering and forwarding
-----------------------

Accesses to one bank take effect in grant order. A full write granted in
cycle ``g`` is in the RAM from cycle ``g+2`` on, so every access granted
after it reads it from the RAM. A partial write granted in cycle ``g``
writes the RAM in ``g+4``; no access is granted in ``g+3`` (``port_busy``);
accesses granted in ``g+1`` and ``g+2`` read the RAM before the write-back
and are served by forwarding. A scrub read granted in ``g`` that corrected
an error writes back in ``g+4`` too, but only if no access was granted in
``g+3``; its corrected word is forwarded like a merged word:

* In S3, the access looks for the newest older entry of the same row in S4
  (granted one cycle earlier), then in S5 (two cycles earlier). A partial
  write or scrub entry found there supplies its merged (or corrected) data
  and its poison flag in place of the RAM word. A full write found there
  stops the search: it was in the RAM before this access read it, and it
  overwrote everything older. Reads in S4 or S5 are skipped.
* A forwarded value is not checked again: its own access already reported
  the error of the stale RAM word, so the forwarding access raises no SBE
  event for it; a poisoned forwarded value is returned with
  ``c_rsp_poison`` and raises a DBE event for the forwarding access.
* A partial write followed by a full write to the same row one or two cycles
  later: the full write reaches the RAM first (S1), so the older write-back
  must not land after it. In S4 a write-back is cancelled when S3 or S2
  holds a full write to the same row.
* Two partial writes to one word granted back to back (or one cycle apart):
  the younger merges into the older one's merged word (forwarding from S4 or
  S5) and its write-back comes one or two cycles after the older one's, so
  the word ends with both updates.

The cases, with accesses X granted at ``g`` and Y granted at ``g+d`` to the
same word (Y is the younger):

====== ======== ===== =============================================================
X      Y        d     Result
====== ======== ===== =============================================================
full   any      >= 1  Y reads X's word from the RAM (X written at g+1)
part.  read     1, 2  Y forwards X's merged word from S4 (d=1) or S5 (d=2)
part.  read     >= 4  Y reads the RAM after X's write-back (g+4); d=3 is not granted
part.  part.    1, 2  Y merges into X's merged word; Y's write-back follows X's
part.  full     1, 2  X's write-back is cancelled; the word is Y's data
scrub  full     1, 2  the scrub write-back is cancelled; the word is Y's data
scrub  any      3     Y takes the S1 slot; a corrected scrub word is read again
part.  scrub    1, 2  the scrub read forwards X's word; no scrub write-back
====== ======== ===== =============================================================

Arbitration
-----------

Per bank, ``nh_arb_prio_rr`` over all LANES lanes: a lane requests bank
``b`` when ``c_req_valid`` is high and its address maps to ``b``. The
highest ``spad_prio`` level among the requesters wins; within that level the
round-robin pointer (one per bank, shared by all levels) moves past the
granted lane after every grant. A bank grants at most one access per cycle,
and grants nothing

* before ``spad_init_done``;
* while ``port_busy`` (a partial write is in S3);
* to a read, a partial write or the scrubber while ``read_busy`` (the bank's
  ECC event queue is not empty, or its S4 holds an error); full writes are
  still granted.

Otherwise a request that maps to a bank is granted by that bank's arbiter
in the same cycle unless another lane wins the same bank: no lane waits for
an access to a different bank, and each bank serves one access per cycle
(asserted in ``nh_spad_arb_chk``). A lane that is not granted may change or
withdraw its request.

Fault events and error counters
-------------------------------

Every read-type access (read, partial write, scrub read) whose value has an
error raises one event in its S4: SBE when its own decode corrected a bit,
DBE when the returned or merged value is poisoned. Each event goes into its
bank's 4-entry queue; one queue head per cycle, round robin over the banks,
becomes a fault event (``flt_valid`` pulse, ``flt_src`` = NH_FLT_SPAD_SBE or
NH_FLT_SPAD_DBE; ``flt_info = {client[2:0], 0, word address}`` with the
client in bits 39:37 and the word address in bits WADDR_W-1:0) and, in the
same cycle, one ``ecc_sbe`` or ``ecc_dbe`` pulse. The event names the job
that runs when it leaves the queue: ``flt_job`` = ``job_id`` and
``flt_no_job`` = 0 while ``job_active`` is high (the command processor's
``cp_job_active`` and ``cp_job_id``, inputs of ``nh_spad``), else
``flt_job`` = 0 and ``flt_no_job`` = 1 (:doc:`../faults`, "No-job value").
An event leaves its S4 at ``t+4`` and reaches the port at ``t+6`` at the
earliest.

No event is lost, so the counters count every error: a bank with an error in
S4 or a non-empty queue grants no read-type access, so at most the three
younger accesses in S1..S3 can still add events, and four entries hold them
(asserted in ``nh_spad_evt_chk``). The cost is throughput under errors: a
bank whose reads keep finding errors (for example a stuck bit under a
streaming read) serves reads at the rate its events drain, at most one event
per cycle for all banks together; reads of other banks and full writes are
not held.

The client of an event is ``NH_SC_*`` of the lane; the scrubber's events
carry ``NH_SC_SCRUB``. Severity and counting are the fault manager's and the
register file's (SPAD_SBE log, SPAD_DBE abort by default).

Scrubber
--------

While ``scrub_en`` is high, after ``spad_init_done``, the scrubber walks the
pointer ``{row, bank}`` from 0: all banks of row 0, then row 1, and so on,
wrapping after the last row. It has one scrub read in flight:

1. It requests the word at the pointer; the bank's arbiter grants it only in
   a cycle with no lane request on that bank (and not ``port_busy`` or
   ``read_busy``). The request waits as long as the bank is busy.
2. The grant reloads the pacing counter with ``scrub_interval``; the next
   request is raised when the counter has counted down to zero and the
   current read is done (its S4, four cycles after the grant). Two scrub
   grants are therefore at least ``max(6, scrub_interval + 2)`` cycles
   apart, more when the bank is busy: at most one word every six cycles for
   an interval of 0 to 4.
3. The scrub read goes down the bank pipeline as a partial write with an
   empty mask. No error: nothing is written. Single-bit error: the corrected
   word is written back in S4 and an SBE event is raised, if the S1 slot is
   free in that cycle; if a client was granted in the cycle before, the
   client keeps the slot, no event is raised, and the pointer does not move,
   so the word is read again. Double-bit error: a DBE event, no write-back.
   A younger full write to the word cancels the write-back (the word is
   the new data).
4. When the read is done (without a retry) the pointer advances.

``scrub_en`` low stops new requests; a read in flight completes. A full
walk takes ``SPAD_WORDS`` scrub reads.

Error injection
---------------

``inj_arm`` captures ``inj_bank_mode``, ``inj_double``, ``inj_bit0``,
``inj_bit1`` and ``inj_addr`` and arms the injection from the next cycle.
Word mode selects the word at word address ``inj_addr`` (bank and row by the
address mapping; an address at or above ``SPAD_WORDS`` selects nothing);
bank mode selects every word of bank ``inj_addr`` (a value at or above
``SPAD_BANKS`` selects nothing). The first RAM write to a selected word
while armed (a full write in S1, or a partial-write or scrub write-back in
S4; not the zero sweep) stores the code word with bit ``inj_bit0`` flipped,
and bit ``inj_bit1`` too when ``inj_double`` (bit indices 0..63 are data
bits, 64..71 check bits; an index above 71 flips nothing, and
``inj_bit1 == inj_bit0`` with ``inj_double`` flips that one bit). The injection
then disarms and ``inj_done`` pulses the next cycle. An ``inj_arm`` while
armed replaces the pending request. A write that has no write-back (a
partial write to a poisoned word, a scrub read without an error) is not a
write.

Zero sweep
----------

Reset sets ``init_active``; counting the first cycle with ``rst`` low as
cycle 0, every bank writes the code word of data zero (all 72 bits zero) to
row ``k`` in cycle ``k`` through its encoder and RAM write path, and
``spad_init_done`` is high from cycle ROWS on (4,096 in macrocell, 512 in
smallcell) until reset. No lane or scrubber grant is given before.

A reset during traffic drops every access in flight (no response is given
for reads granted before the reset), clears the event queues, the scrubber
and any armed injection, and starts the zero sweep again.

SECDED code
-----------

Hsiao (72,64): code bits 63:0 are the data, 71:64 the check bits. Check bit
``r`` is the even parity of the data bits whose column has bit ``r`` set;
data bits 0..55 take the 56 weight-3 columns in ascending numeric order,
data bits 56..63 the rotations of ``8'h1F`` (weight 5), and check bit ``r``
has column ``1 << r``. All columns are distinct and odd, so every single-bit
error (data or check) gives its own column as syndrome and is corrected,
and every double-bit error gives an even, non-zero syndrome and is detected.
Every check-bit row has 26 data bits. An odd syndrome that is no column
(three or more errors) is reported as uncorrectable.

Bank schedule of the matmul target
----------------------------------

Macrocell, INT8 256x256x256, A ``[M][K]`` and B ``[N][K]``, rows of 256 bytes
(32 words). Word ``kw`` (k-steps 8kw..8kw+7) of A row ``m`` is at
``A0 + 32m + kw``, of B row (output column) ``n`` at ``B0 + 32n + kw``. Each
side reads one word per array row (A, 32 rows) or column (B, 16 columns)
every 8 cycles: 4 A words and 2 B words per cycle. The schedule below
assumes the operand sequencer reads, in cycle ``c`` (0..7) of a group, A
rows ``4c + i`` on OPA lane ``i`` and B columns ``2c + j`` on OPB lane
``j``, for one word ``kw``, and that A0 is a multiple of 256 words (2 KiB).

With ``A0`` a multiple of 256 words, bank(A word) =
``kw[3:0] ^ {m[2:0], kw[4]}``: for a given ``kw`` the four A words of a
cycle differ in ``m[1:0]`` and so in bank bits 2:1, and never conflict. The
two B words differ in ``n[0]`` and never conflict. All A words of one ``kw``
have the same bank bit 0 (``kw[0] ^ kw[4]``):

=== ======================== ======================== =========================
c   A banks, kw = 0          B banks, kw = 0, B0 = 0  B banks, kw = 0, B0 = 16
=== ======================== ======================== =========================
0   0, 2, 4, 6               0, 2                     1, 3
1   8, 10, 12, 14            4, 6                     5, 7
2   0, 2, 4, 6               8, 10                    9, 11
3   8, 10, 12, 14            12, 14                   13, 15
4   0, 2, 4, 6               0, 2                     1, 3
5   8, 10, 12, 14            4, 6                     5, 7
6   0, 2, 4, 6               8, 10                    9, 11
7   8, 10, 12, 14            12, 14                   13, 15
=== ======================== ======================== =========================

(B0 in the column heads is B0 - A0 modulo 256 words.) Results, counted
over all 32 ``kw`` and 8 cycles of a group as extra cycles per cycle (in
each cycle, the largest number of the six words that fall into one bank,
minus one):

* ``B0 - A0`` an odd multiple of 16 words (128 bytes) modulo 256 words
  (16, 48, ..., 240): A words are always in banks of one parity and B words
  in the other; no conflict in any cycle, for any phase between the A and
  B group schedules as long as both read the same ``kw``. The six operand
  words of a cycle use six different banks, ten banks stay free for the DMA,
  vector and selector lanes.
* ``B0 - A0`` a multiple of 256 words (both 2 KiB aligned): with B columns
  read in plain order as assumed here, A and B meet in two banks on 2 of
  every 4 cycles, 0.5 extra cycles per cycle. The operand sequencer reads the
  B columns of a group in a permuted order instead (:doc:`opseq`, "Bank
  schedule and cycle analysis of the matmul target"), under which this
  placement is conflict free too; the matmul target test uses it.
* B reading the next ``kw`` while A reads the current one (sides one group
  apart): 0.03 extra cycles per cycle with 2 KiB alignment, 0.59 with the
  128-byte offset; the offset rule assumes the same ``kw`` on both sides.
* Any order that reads A rows ``m`` and ``m + 8`` in one cycle puts them in
  one bank (``m[2:0]`` equal): for example lane ``i`` reading rows
  ``8i + c`` puts all four A words of a cycle in one bank.

With plain B order the matmul target would need B placed an odd multiple of
128 bytes from a 2 KiB boundary relative to A; with the sequencer's permuted B
order, a multiple of 2 KiB works as well. The output rows written by the
vector lanes (0.25 words per cycle on average) and the vector unit's parameter
reads take the ten free banks at priority 2. The sequencer's zero-point lane
(the last OPB lane, 16 words per column block) requests only banks that no
operand lane requests in the same cycle (:doc:`opseq`, "Zero-point lane"), so
it never meets the six operand words of a cycle either.

Checkers
--------

Bound by ``dv/assertions/nh_spad_binds.sv`` (concurrent SVA):

* ``nh_spad_chk``: ``c_req_ready`` only with ``c_req_valid`` and never before
  ``spad_init_done``; ``c_rsp_valid`` of a lane high exactly
  ``NH_SPAD_RD_LAT`` cycles after each accepted read and at no other time;
  ``spad_init_done`` never falls; ``flt_valid`` only with an ECC source and
  with exactly one of ``ecc_sbe`` / ``ecc_dbe``; ``inj_done`` only after an
  armed injection.
* ``nh_spad_arb_chk``, per bank: at most one grant (lanes and scrubber), only
  to a lane that requests the bank, none before ``init_done`` or while
  ``port_busy``, no read-type grant while ``read_busy``, the scrubber only
  without a lane request; an eligible request always gets the bank's grant
  to some lane (work conserving).
* ``nh_spad_bank_chk``: no access during the zero sweep; S1 empty the cycle
  after ``port_busy``; a write-back never meets an S1 access; injection only
  on a RAM write. Covers: forwarding from S4 and from S5, a partial-write
  write-back and its cancellation, a scrub slot given to a client.
* ``nh_spad_evt_chk``: an event push always finds room in its queue; at most
  one queue drains per cycle; every drain is a fault event one cycle later.
