Unit interfaces
===============

This page fixes every interface between the units of ``nh_npu_top``: names,
widths, handshakes and timing. Field encodings are in ``rtl/include/nh_defs.vh``
and ``rtl/include/nh_regs.vh``; the descriptor formats are in
:doc:`descriptors`. A unit may add ports only by changing this page first.

Conventions
-----------

* One core clock ``clk`` and one register clock ``clk_reg``. The top-level
  resets ``rst_n`` and ``rst_reg_n`` are asynchronous active-low inputs; each
  is synchronized in its own domain by ``nh_reset_sync`` and every flop below
  uses the resulting synchronous active-high ``rst`` (``rst_reg`` in the
  register domain).
* Valid/ready: a transfer happens in a cycle where both are high. Once valid
  is high, it and the payload stay stable until the transfer. Ready may
  depend on valid only through registered state; valid never depends on
  ready.
* Pulse: a signal high for one cycle per event, with no handshake; the
  receiver always accepts it.
* Every unit output that leaves the unit is driven from a flop, except
  ``ready`` signals that come from a skid buffer or FIFO state register,
  and the scratchpad request valids of the operand sequencer and the vector
  unit: they are request registers gated by ``abort_req`` (itself a
  register of the command processor), so that no request is presented in
  the cycle the abort rises; the operand sequencer's requests are also
  gated by its early end of a command (``drop``, a state register), and its
  zero-point lane also withdraws its request when one of the unit's own
  operand request registers names the same bank.
* Multi-lane buses are packed: lane ``l`` of a bus of element width ``W`` is
  bits ``[l*W +: W]``.
* Widths derived from parameters (``$clog2``) are computed in the module, and
  each module checks its parameters at elaboration (an illegal combination
  calls ``$fatal`` inside a generate ``if``; Yosys and Verilator stop there).

Parameters of ``nh_npu_top``
----------------------------

=============== ========= ========= =================================================
Parameter       macrocell smallcell Meaning
=============== ========= ========= =================================================
ARRAY_ROWS      32        4         MAC array rows (M, output pixels or tokens)
ARRAY_COLS      16        4         MAC array columns (N, output channels)
AXI_DATA_W      256       64        AXI4 data width, bits
AXI_ID_W        5         3         AXI4 ID width; at least clog2(RD_BURSTS+1) and
                                    clog2(WR_BURSTS+1)
SPAD_KB         512       16        scratchpad size, KiB
SPAD_BANKS      16        4         scratchpad banks, a power of two
RD_BURSTS       16        4         read bursts in flight
WR_BURSTS       8         2         write bursts in flight
SEL_CMPS        8         2         selector comparators
VEC_LANES       32        4         vector lanes, a multiple of ARRAY_COLS
MAX_TOKENS      4096      256       tokens
MAX_HEADS       16        4         heads
MAX_BURST_BEATS 256       16        longest DMA burst in beats (1..256); a DMA burst
                                    is at most min(MAX_LEN + 1, MAX_BURST_BEATS) beats
ATTN_PRESENT    1         1         1: ATTN is issued to the attention sequencer
                                    (ENG_PRESENT bit ATTN); 0: it completes with
                                    NO_ENGINE and the sequencer stays idle
CP_LOCKSTEP     1         1         1: the command processor is a lockstep pair with a
                                    shadow copy and a comparator (command processor
                                    page, "Lockstep pair"); 0: a single copy; other
                                    values stop elaboration
=============== ========= ========= =================================================

Derived: ``SPAD_WORDS = SPAD_KB*128`` (64-bit words), ``SPAD_WADDR_W =
clog2(SPAD_WORDS)``, ``SPAD_BADDR_W = SPAD_WADDR_W + 3`` (byte address),
``DMA_LANES = AXI_DATA_W/64``, ``OPA_LANES = max(1, ARRAY_ROWS/8)``,
``OPB_LANES = max(1, ARRAY_COLS/8) + 1`` (the B operand lanes and one lane
for the B zero points), ``VEC_SP_LANES = max(1, VEC_LANES/8)``.
The address width of the AXI4 port is ``NH_AXI_ADDR_W`` (40).

Top-level ports
---------------

================== ===== ============== =========================================
Port               Dir   Domain         Meaning
================== ===== ============== =========================================
clk                in                   core clock, 400 MHz
rst_n              in    async          core reset, active low
clk_reg            in                   register clock, 100 MHz
rst_reg_n          in    async          register reset, active low
m_axi_aw*          out   clk            AWID, AWADDR, AWLEN, AWSIZE, AWBURST,
                                        AWLOCK, AWCACHE, AWPROT, AWQOS, AWVALID;
                                        AWREADY in
m_axi_w*           out   clk            WDATA, WSTRB, WLAST, WVALID; WREADY in
m_axi_b*           in    clk            BID, BRESP, BVALID; BREADY out
m_axi_ar*          out   clk            as AW
m_axi_r*           in    clk            RID, RDATA, RRESP, RLAST, RVALID; RREADY out
s_axil_aw*         in    clk_reg        AWADDR, AWPROT, AWVALID; AWREADY out
s_axil_w*          in    clk_reg        WDATA (32), WSTRB, WVALID; WREADY out
s_axil_b*          out   clk_reg        BRESP, BVALID; BREADY in
s_axil_ar*         in    clk_reg        ARADDR, ARPROT, ARVALID; ARREADY out
s_axil_r*          out   clk_reg        RDATA, RRESP, RVALID; RREADY in
irq_done           out   clk            level: IRQ_STATUS.done and IRQ_MASK.done
irq_fault          out   clk            level: IRQ_STATUS.fault and IRQ_MASK.fault
fault_fatal        out   clk            level: a fatal fault occurred; held until reset
================== ===== ============== =========================================

Port names are lower case with the ``m_axi_`` and ``s_axil_`` prefixes
(``m_axi_awaddr``, ``s_axil_rdata``). AXI4-Lite addresses are 12 bits wide.
AxSIZE is always the full data width, AxBURST is INCR, AxLOCK, AxCACHE,
AxPROT and AxQOS are driven to 0, 4'b0011, 3'b000 and 4'b0000.

Both AXI ports are registered at the boundary of ``nh_npu_top``: a register
slice (``nh_axi4_slice`` between the DMA's manager ports and ``m_axi_*``,
``nh_axil_slice`` between ``s_axil_*`` and the register unit) holds one
``nh_skid_buf`` per channel. Every output of the two ports, ready signals
included, comes from a flop, and every input (valids, readies, IDs, data,
responses) is captured by a skid buffer before it reaches the DMA's
arbitration and channel state or the register port's access logic. Each
channel adds one cycle: AW, W and AR leave one cycle after the DMA (or the
register unit) presents them, and B and R reach the DMA one cycle after
they arrive at the port, so a read or write round trip of the DMA or the
command processor takes two cycles more than the unit alone. Throughput is
one transfer per cycle on every channel; the slices never reorder or merge
transfers.

Register access bridge (clk_reg to clk)
---------------------------------------

``nh_axil_slave`` (clk_reg) accepts one access at a time: AW and W in either
order, then one B; or AR, then one R. It launches the access through
``nh_cdc_req_ack`` (toggle request, address, data and strobes held stable
until the acknowledge toggles back) and the core-domain side presents it to
the register file as:

=================== ===== ==================================================
Signal              Width Meaning
=================== ===== ==================================================
reg_req_valid       1     pulse: one access
reg_req_write       1     1 write, 0 read
reg_req_addr        12    byte offset, bits 1:0 ignored
reg_req_wdata       32
reg_req_wstrb       4
reg_rsp_valid       1     pulse, 1 to 4 cycles after reg_req_valid
reg_rsp_rdata       32
reg_rsp_err         1     1: unmapped offset (answers SLVERR)
=================== ===== ==================================================

Engine issue ports (command processor to engines)
-------------------------------------------------

One port per engine ``e`` of ``NH_ENG_*`` except CTRL, packed as vectors of
``NH_ENG_NUM - 1`` entries at the top level. The DMA takes DMA0..DMA3, the
operand sequencer ARRAY, the vector unit VECTOR (and the ARRAY completions,
see below), the selector SELECT and the attention sequencer ATTN.

==================== ====== ======= ===========================================
Signal               Width  Dir     Meaning
==================== ====== ======= ===========================================
cmd_valid            1      to e    a descriptor for this engine
cmd_ready            1      from e  the engine accepts it
cmd_desc             512    to e    the whole descriptor, word n in [32n+31:32n];
                                    valid while cmd_valid of the port is high
cmd_tag              4      to e    queue slot of the descriptor, as cmd_desc
cpl_valid            1      from e  pulse: the oldest accepted command completed
cpl_status           8      from e  NH_ST_*, with cpl_valid
busy                 1      from e  level: holds an accepted, uncompleted command
progress             1      from e  pulse: the engine moved data (watchdog)
abort_req            1      to all  level: drop all work (shared by all engines)
quiesced             1      from e  level: abort_req seen, no work and no
                                    transaction outstanding
==================== ====== ======= ===========================================

Rules:

* ``cmd_valid`` stays high with its descriptor until ``cmd_ready``, except
  that the command processor withdraws an offer in the cycle ``abort_req``
  rises.
* The command processor has one offer register: ``cmd_desc`` and
  ``cmd_tag`` carry the same value on every port, and at most one port has
  ``cmd_valid`` high at a time, so an engine reads ``cmd_desc`` only while
  its own ``cmd_valid`` is high. A command is offered only to an engine
  that shows ``cmd_ready`` when the offer is loaded. An engine holds
  ``cmd_ready`` high, once raised, until it accepts a command or
  ``abort_req`` rises; every engine of this release does. An engine that
  drops ``cmd_ready`` on its own is still served correctly (the offer stays
  until it is accepted), but while it holds the offer no other engine is
  offered a command.
* An engine completes its commands in the order it accepted them, one
  ``cpl_valid`` pulse each, and only when the results are visible: every
  scratchpad write accepted by the scratchpad and every AXI write answered
  by its B response.
* The ARRAY engine's commands are accepted by the operand sequencer and
  completed by the vector unit (``array_cpl_valid``, ``array_cpl_status``)
  when the last output row of the command's last tile is accepted by the
  scratchpad.
* ``abort_req`` rises at most once per abort and stays high until every
  engine shows ``quiesced``. While it is high an engine accepts no command
  (``cmd_ready`` low), starts no new transaction, drops what it holds,
  writes nothing more to the scratchpad or to memory, and raises
  ``quiesced`` when nothing is outstanding. Completions during the abort are
  ignored by the command processor. When ``abort_req`` falls the engine is
  idle with empty queues and drops ``quiesced``. ``quiesced`` is a register:
  it is high only in cycles whose previous cycle had ``abort_req`` high, so
  it falls one cycle after ``abort_req``.
* ``busy`` and ``progress`` feed the watchdog and the busy-cycle counters.
* While an ATTN command runs, the issue ports of the engines it reserves
  (ARRAY, VECTOR, the DMA channels K_CHAN and V_CHAN) belong to the
  attention sequencer: ``nh_npu_top`` selects the sequencer's ``cmd_valid``
  and ``cmd_desc`` for engine ``e`` while its register ``att_own[e]`` is
  high and gives that engine's ``cmd_ready`` and ``cpl_valid`` to the
  sequencer instead of the command processor (attention sequencer page,
  "Ports"). The command processor's reservation guarantees that it has no
  command outstanding on an owned engine. The sequencer has one offer
  register too, so at most one command processor offer and one sequencer
  offer are high at a time, on different engines; each engine reads only
  its own port's ``cmd_desc``.

Fault event ports (units to the fault manager)
----------------------------------------------

One port per unit: command processor, DMA, scratchpad, operand sequencer
(which also carries the checksum unit's events), vector unit, SELECT engine
(selector and importance tables), attention sequencer and the lockstep
comparator of the command processor pair (ports 0 to 7 in this order,
``FP_*`` in ``nh_npu_top``; the comparator's port raises only LOCKSTEP and is
always quiet with ``CP_LOCKSTEP`` = 0). The fault manager's watchdogs feed it
through an internal port of their own.

============ ====== ============================================================
Signal       Width  Meaning
============ ====== ============================================================
flt_valid    1      pulse: one event; the fault manager accepts every cycle
flt_src      5      NH_FLT_* source
flt_job      8      job id of the command, or of the job running (the
                    scratchpad: of the job running when it raises the event)
flt_no_job   1      scratchpad port only: the event was raised while no job
                    ran (``flt_job`` is 0); the capture stores job 0x100
                    (:doc:`faults`, "No-job value")
flt_info     40     address (memory or scratchpad byte address) or detail
============ ====== ============================================================

A unit with two events in one cycle reports the first and holds the second
for the next cycle (a small event FIFO); none is lost. The fault manager
returns to the command processor ``flt_abort`` (pulse: an accepted event has
severity abort or fatal) and ``flt_fatal`` (level, held until reset).

Scratchpad client ports
-----------------------

Each client has ``L`` independent lanes. A lane issues one word access per
cycle. The ports of client ``c`` (``dma``, ``opa``, ``opb``, ``vec``,
``sel``) are:

=================== ============ ========= ====================================
Signal              Width        Dir       Meaning
=================== ============ ========= ====================================
c_req_valid         L            to spad   request per lane
c_req_ready         L            from spad granted this cycle
c_req_write         L            to spad   1 write, 0 read
c_req_addr          L*WADDR      to spad   word address (byte address >> 3)
c_req_wdata         L*64         to spad   write data
c_req_wmask         L*8          to spad   byte enables; 8'hFF is a full write,
                                           anything else a read-modify-write
c_rsp_valid         L            from spad read data, exactly NH_SPAD_RD_LAT
                                           cycles after the read was accepted
c_rsp_rdata         L*64         from spad corrected read data
c_rsp_poison        L            from spad the word had a double-bit error
=================== ============ ========= ====================================

Rules:

* ``c_req_ready`` is the bank arbiter's grant for that lane's bank this
  cycle. It is the one ready in the block that depends combinationally on the
  requests of the same cycle (every client's ``c_req_valid``); every client
  therefore drives its requests from flops and captures ``c_req_ready`` into
  flops, so no combinational path runs from one client through the arbiter
  into another. A lane may change its request when not granted (a request is
  not a promise), but a client that keeps a request pending keeps it stable.
* Responses have no back-pressure: a client issues a read only when it has
  room for the data ``NH_SPAD_RD_LAT`` cycles later.
* Ordering: accesses to one bank are served in grant order. A write is
  visible to every access granted after it, including the read-modify-write
  of a partial write in flight (forwarding); no update is lost when two
  partial writes to one word are granted back to back.
* Bank of word address ``a``: ``a[B-1:0] ^ a[2B-1:B]`` with ``B =
  log2(SPAD_BANKS)``; row within the bank: ``a >> B``.
* Arbitration per bank: the highest programmed client priority wins
  (``SPAD_PRIO`` register, 2 bits per client, higher wins, reset: DMA 2,
  OPA 3, OPB 3, VEC 2, SEL 1); equal priorities rotate round robin over
  requesting lanes; the scrubber takes only cycles with no request.
* Lane counts: DMA ``DMA_LANES``, OPA ``OPA_LANES``, OPB ``OPB_LANES``,
  VEC ``VEC_SP_LANES``, SEL 1.
* The scratchpad raises ``spad_init_done`` once the zero sweep after reset
  has written every word; no grant is given before.

Scratchpad control (register file to scratchpad)
------------------------------------------------

``scrub_en``, ``scrub_interval`` (24 bits), ``inj_arm`` (pulse), ``inj_bank_mode``,
``inj_double``, ``inj_bit0`` (7), ``inj_bit1`` (7), ``inj_addr`` (32),
``spad_prio`` (12, 2 bits per client in NH_SC_* order); from the command
processor ``cp_job_active`` and ``cp_job_id`` (8), the job that scratchpad
fault events name; back: ``inj_done``
(pulse, the armed injection happened), ``ecc_sbe`` and ``ecc_dbe`` (pulses,
counted by the register file). Each corrected or uncorrectable error is also a
fault event (NH_FLT_SPAD_SBE or NH_FLT_SPAD_DBE) whose info field is
``{client[2:0] in bits 39:37, word address in the low bits}``.

Keep-list slot location (register file to the DMA and the operand
sequencer): ``kl_base`` (scratchpad byte address of slot 0,
``log2(SPAD_KB * 1024)`` bits, bits 5:0 zero; register KL_BASE) and
``kl_shift`` (5 bits, log2 of the slot size, already clamped to
``NH_KL_SHIFT_MIN..NH_KL_SHIFT_MAX``; register KL_SHIFT), levels from
registers. Slot ``s`` starts at ``kl_base + (s << kl_shift)`` modulo the
scratchpad size.

Command processor memory port (on the DMA's AXI manager)
--------------------------------------------------------

The command processor reads descriptors and writes completion records through
a client port of ``nh_dma`` that shares the AXI manager with the four channels
(round robin on AR and on AW). Its read bursts use ID ``RD_BURSTS`` and its
writes ID ``WR_BURSTS``; at most one read and one write of this port are
outstanding.

================== ============== ======= =========================================
Signal             Width          Dir     Meaning
================== ============== ======= =========================================
cp_rd_valid        1              to dma  read request
cp_rd_ready        1              to cp
cp_rd_addr         40             to dma  byte address, AXI_DATA_W/8 aligned
cp_rd_len          8              to dma  beats - 1; never crosses 4 KiB
cp_rd_data_valid   1              to cp   one R beat, no back-pressure
cp_rd_data         AXI_DATA_W     to cp
cp_rd_data_last    1              to cp
cp_rd_data_resp    2              to cp   RRESP of the beat
cp_wr_valid        1              to dma  write request (AW with its data)
cp_wr_ready        1              to cp
cp_wr_addr         40             to dma  byte address, AXI_DATA_W/8 aligned
cp_wr_len          8              to dma  beats - 1 (0 or 1)
cp_wr_data         2*AXI_DATA_W   to dma  beat n in [n*AXI_DATA_W +: AXI_DATA_W]
cp_wr_strb         2*AXI_DATA_W/8 to dma
cp_wr_resp_valid   1              to cp   pulse: the B response
cp_wr_resp         2              to cp   BRESP
================== ============== ======= =========================================

The per-burst response timer (``AXI_TIMEOUT``) covers this port too; a timed
out read or write answers with ``cp_rd_data_resp`` or ``cp_wr_resp`` SLVERR
and a fault event is raised by the command processor.

Register file to command processor
----------------------------------

``ctrl_enable``, ``sw_abort`` (pulse), ``ring_base`` (2 x 40), ``ring_size``
(2 x 16), ``ring_prod`` (2 x 16), ``ring_enable`` (2), ``ring_restart`` (2,
pulses), ``cmdq_inj_arm`` (pulse), ``cmdq_inj_word`` (4), ``cmdq_inj_bit`` (5),
``quiesce_limit`` (32). Back: ``ring_cons`` (2 x 16), ``ring_state`` (2 x 2),
``cp_busy``, ``cp_job_active``, ``cp_job_id`` (8), ``cp_aborting``,
``cp_irq_done`` (pulse: a JOB_END with IRQ_EN retired), ``cp_progress``
(pulse: a command issued, a descriptor retired or a fetched descriptor
written into the queue; the CTRL engine's watchdog progress), ``cmdq_inj_done``
(pulse). Lockstep comparator self-test (to the pair, not to either copy):
``ls_inj_arm`` (pulse, LS_INJ bit 0) and ``ls_inj_grp`` (3, LS_INJ bits
10:8, a level); back ``ls_inj_done`` (pulse: the inverted compare happened;
it clears LS_INJ bit 0). The register file also gives ``axi_timeout`` (32) to the DMA and
``wdog_limit`` (32) to the fault manager, and counts the performance pulses
``axi_rd_beat`` and ``axi_wr_beat`` from the DMA, ``axi_ar_stall`` from the
AXI4 register slice (AR stall cycles at the ``m_axi_*`` port; the DMA's own
stall pulse, of its side of the slice, is left unconnected) and the
``busy`` levels of every engine and of the command processor.

Register file to operand sequencer
----------------------------------

Checksum fault injection: ``csum_inj_arm`` (level: CSUM_INJ bit 0),
``csum_inj_tgt`` (0 product, 1 accumulator), ``csum_inj_row`` (5),
``csum_inj_col`` (5), ``csum_inj_mask`` (32). Back: ``csum_inj_taken``
(pulse: the arm was taken at the start of an INT8 tile; it clears bit 0).

Compute path
------------

Operand sequencer to vector unit: tile information, one per output tile, in
tile order, through a FIFO of at least four entries (valid/ready):

============== =============== ================================================
Signal         Width           Meaning
============== =============== ================================================
ti_c_addr      SPAD_BADDR_W    byte address of output row 0, column 0 of the tile
ti_c_stride    SPAD_BADDR_W    bytes between output rows (``ti_c_trans``: between
                               output columns)
ti_p_addr      SPAD_BADDR_W    parameter record of the tile's column 0
ti_rows        clog2(ROWS+1)   valid rows, 1..ARRAY_ROWS
ti_cols        clog2(COLS+1)   valid columns, 1..ARRAY_COLS
ti_out_fmt     2               NH_OUT_*: the element format; ``NH_OUT_INT8``
                               (one byte) for an FP8 output
ti_out_f8      1               FP8 output (the command's OUT_F8): the tile's
                               elements are ``fp8(v)`` of the floating-point
                               output path, stored as INT8 elements
ti_out_e5      1               with ``ti_out_f8``: FP8 E5M2 (else E4M3); 0
                               without it
ti_out_signed  1
ti_bias_en     1
ti_clip_en     1
ti_out_zp      8
ti_clip_lo     8
ti_clip_hi     8
ti_last        1               last tile of the command
ti_poison      1               an operand of this command had a double-bit error
ti_job         8               job id
ti_desc_err    1               the command's descriptor is illegal: no data
                               follows; the vector unit completes the command
                               with DESC_ERR (ti_last is 1)
ti_in_fmt      4               the command's IN_FMT (NH_FMT_INT8, NH_FMT_BF16 or
                               NH_FMT_INT4; an FP8 command gives NH_FMT_BF16)
ti_c_trans     1               the command's C_TRANS (MATMUL mode word): element
                               (r, c) of the tile is at ``ti_c_addr +
                               c*ti_c_stride + r*size``; the vector unit stores
                               such a tile column by column
ti_col_mask    COLS            columns of the tile to write (bit c for column c,
                               with c below ``ti_cols``): all ones except for
                               the pruned head columns of a GROUPED MATMUL with
                               KL_HEADS and its GROUP_SKIP columns; zero with
                               ti_desc_err
ti_acc_en      1               the command's ACC_C (GROUPED MATMUL): the drain
                               adds the INT32 partial of each element to its
                               sum before the output path
ti_acc_addr    SPAD_BADDR_W    byte address of the partial of the tile's element
                               (row 0, column 0): ``ACC + m0*ACC_STRIDE +
                               4*n0``, or with ``ti_c_trans`` ``ACC +
                               n0*ACC_STRIDE + 4*m0``; element (r, c) is at
                               ``ti_acc_addr + r*ti_acc_stride + 4c`` (with
                               ``ti_c_trans``: ``+ c*ti_acc_stride + 4r``)
ti_acc_stride  SPAD_BADDR_W    the command's ACC_STRIDE (bytes between partial
                               rows, or columns with ``ti_c_trans``)
ti_fp_path     1               the command's FP_PATH (MATMUL): an INT8 or INT32
                               output takes the floating-point output path
ti_imp_head    1               the command's IMP_HEAD (MATMUL): the column
                               sums of ``|v|`` go out as head scores
ti_imp_one     1               IMP_HEAD without GROUPED: every column's sum is
                               an update of head ``ti_imp_hidx``
ti_imp_hidx    8               the command's IMP_HIDX with ``ti_imp_one``,
                               else 0
ti_col0        16              the tile's first output column ``n0`` (the head
                               of column c is ``ti_col0 + c`` without
                               ``ti_imp_one``)
============== =============== ================================================

With ti_desc_err, ``ti_acc_addr`` and ``ti_col0`` are zero; ``ti_acc_en``,
``ti_acc_stride``, ``ti_fp_path``, ``ti_imp_head``, ``ti_imp_one`` and
``ti_imp_hidx`` carry the descriptor's fields there and mean nothing (no
tile follows).

Accumulator drain to vector unit (valid/ready; the drain waits, the array
never does):

============== ================ ==============================================
Signal         Width            Meaning
============== ================ ==============================================
dr_data        VEC_LANES*32     INT32 sums (``dr_fp`` = 0) or FP32 bit patterns
                                of ``fl(E + O)`` (``dr_fp`` = 1); lane l is
                                row r0 + l / COLS, column l % COLS
dr_row0        clog2(ROWS)      first row of this vector
dr_last        1                last vector of the tile
dr_fp          1                the vector is FP32 (a BF16-input tile); always
                                equal to ``ti_in_fmt == NH_FMT_BF16`` of the
                                tile's entry, which the vector unit uses
============== ================ ==============================================

A tile drains as ``ARRAY_ROWS*ARRAY_COLS/VEC_LANES`` vectors in row order;
an INT4 tile as one or two such tiles (its lower and upper halves, each
with its own entry; :doc:`units/accum`, "INT4 tiles").
The vector unit pairs the drained tiles with tile information entries in
order (an entry with ti_desc_err has no drained tile).

Operand sequencer, MAC array and accumulator drain (no handshake; the array
never stalls). Row and column signals are already skewed by the sequencer:
row r is r cycles and column c is c cycles behind row and column 0.

================ ================ ========= =====================================
Signal           Width            Direction Meaning
================ ================ ========= =====================================
arr_a            ROWS*9           seq>array A operand per row, 9-bit signed (zero
                                            point subtracted)
arr_a_valid      ROWS             seq>array row holds a valid A operand
arr_k_valid      ROWS             seq>array a k-step passes the row's edge
arr_k_first      ROWS             seq>array first k-step of a tile: new sum
arr_k_last       ROWS             seq>array last k-step of a tile
arr_k_bank       ROWS             seq>array accumulator bank of the tile
arr_k_fp         ROWS             seq>array BF16 beat (one byte of a BF16 element)
arr_k_hi         ROWS             seq>array high byte of the BF16 element; INT4:
                                            the tile has an upper half
arr_k_i4         ROWS             seq>array INT4 k-step (two weights per column)
arr_k_inj        ROWS             seq>array checksum injection: the chosen row,
                                            first and last k-step of the tile
arr_inj_col      5                seq>array injection: PE column
arr_inj_tgt      1                seq>array injection: 0 product, 1 accumulator
arr_inj_mask     32               seq>array injection: XOR mask
arr_b            COLS*10          seq>array B operand per column: 9-bit signed in
                                            bits 8:0; INT4: two 5-bit signed
                                            weights ``{w1, w0}``
arr_b_valid      COLS             seq>array column holds a valid B operand
tile_done        1                array>acc pulse: the tile's sums are final
tile_done_bank   1                array>acc bank of that tile
tile_done_fp     1                array>acc that tile is BF16 (FP32 partial sums)
tile_done_i4     1                array>acc that tile is INT4 (two outputs per PE)
tile_done_wide   1                array>acc INT4: the tile has an upper half
arr_dr_shift     COLS             acc>array shift the drained bank one step toward
                                            row 0 (one register copy per column)
arr_dr_bank      COLS             acc>array bank being drained (one register copy per
                                            column)
arr_dr_data      VEC_LANES*32     array>acc rows 0..VEC_LANES/COLS-1 of that bank
                                            (BF16: the even partial sums E)
arr_dr_data_odd  VEC_LANES*32     array>acc BF16: the odd partial sums O of those
                                            rows; INT4: the second outputs O
credit_ret       1                acc>seq   pulse: one accumulator bank drained
dr_sum_valid     1                acc>seq   pulse: a drained tile's sum is ready
                                            (tiles in order)
dr_sum           32               acc>seq   sum of the tile's INT32 accumulators
                                            modulo 2^32 (the checksum compare)
================ ================ ========= =====================================

Banks alternate per tile from bank 0 after reset or abort; the sequencer holds
one credit per bank and starts a tile only with a credit.

Quiesce of the ARRAY engine: ``quiesced`` of ARRAY is the AND of the operand
sequencer's, the accumulator's and the vector unit's ``quiesced``; the VECTOR
engine's is the vector unit's.

Busy and progress of the ARRAY engine: the vector unit also drives
``array_busy`` (level: it holds tile information, drain vectors or output
writes of an ARRAY command) and ``array_progress`` (pulse: a drain vector was
accepted or an output word was granted); ARRAY's ``busy`` and ``progress`` are
the OR of these with the operand sequencer's.

SELECT engine
-------------

``nh_select`` takes the SELECT engine issue port and these ports besides:

=================== ============== ======= ======================================
Signal              Width          Dir     Meaning
=================== ============== ======= ======================================
job_begin           1              to sel  pulse: a JOB_BEGIN issued (the command
                                           processor's ``cp_job_begin``); it comes
                                           before the issue of every command of
                                           the job and clears the tables' cleared
                                           flag
kl_base             SPAD_BADDR_W   to sel  register KL_BASE: slot 0 byte address
                                           (bits 5:0 zero)
kl_shift            5              to sel  register KL_SHIFT: log2 of the slot size
sel_req_* sel_rsp_* (client port)  both    the scratchpad client ``sel``, one
                                           lane (Scratchpad client ports)
flt_*               (event port)   from    the SELECT engine's fault event port
                                   sel     (Fault event ports): DESC (opcode in
                                           bits 7:0, ``cmd_tag`` in 11:8) and
                                           POISON (scratchpad byte address of the
                                           poisoned word)
=================== ============== ======= ======================================

``cp_job_begin`` is a registered pulse of ``nh_cmdproc``, one cycle after the
JOB_BEGIN's issue stage; the first command of the job reaches an engine's
``cmd_valid`` at least two cycles later. Like the vector unit, the engine
gates its scratchpad request valid with ``abort_req``.

Importance update streams (attention sequencer to SELECT engine)
----------------------------------------------------------------

Two valid/ready streams into ``nh_select`` (``nh_imptab``), each entering
through a two-entry FIFO, so their readies come from flops. ``TI_W =
clog2(MAX_TOKENS/2)``, ``HI_W = max(1, clog2(MAX_HEADS))``.

=================== ====== ======= =============================================
Signal              Width  Dir     Meaning
=================== ====== ======= =============================================
imp_tok_valid       1      to sel  token beat
imp_tok_ready       1      to attn
imp_tok_pair        TI_W   to sel  token pair ``p``: entries ``2p`` and ``2p+1``
imp_tok_mask        2      to sel  bit 0: entry ``2p`` is updated, bit 1: ``2p+1``
                                   (at least one set)
imp_tok_data        64     to sel  FP32 addends: ``2p`` in bits 31:0, ``2p+1``
                                   in bits 63:32
imp_head_valid      1      to sel  head beat
imp_head_ready      1      to attn
imp_head_index      HI_W   to sel  head ``h``
imp_head_data       32     to sel  FP32 addend
imp_layer_done      1      to sel  pulse: an ATTN command with its importance
                                   flag completed (``L = min(L + 1, 255)``);
                                   raised after its last beat was accepted
imp_cleared         1      to attn level: the tables were cleared or loaded in
                                   this job (an ATTN that updates them is a
                                   descriptor error otherwise)
=================== ====== ======= =============================================

Each accepted entry ``(i, v)`` is applied as ``s[i] = fl(s[i] + v)`` in the
order of acceptance (token and head entries never share a table word, so
the order between the two streams does not matter). Sustained rate: one beat per cycle over both streams and the IMP_ADD
feed together (two token entries per beat); an entry updated by one of the
three previous beats holds its stream for up to three cycles (the adder
loop, :doc:`units/imptab`). While the engine holds the table RAM (IMP_CLEAR,
IMP_STORE, IMP_LOAD, SELECT) the streams are held. The token and head
streams are driven by the vector unit (ATT_IMP and IMP_HEAD tiles of the
attention sequencer's sub-commands) and ``imp_layer_done`` by the attention
sequencer. Both streams are built: the vector unit drives the head stream
(IMP_HEAD tiles) and the token stream (ATT_IMP, its pair beats formed by
``nh_vec_att_tok``), and ``nh_npu_top`` wires both to the SELECT engine.

Attention sequencer
-------------------

``nh_attn`` takes the ATTN engine issue port and these ports besides
(attention sequencer page, "Ports"):

=================== ============== ======= ======================================
Signal              Width          Dir     Meaning
=================== ============== ======= ======================================
att_own             6              out     register: engine ``e`` (DMA0..DMA3,
                                           ARRAY, VECTOR) is owned
att_cmd_valid       6              out     sub-command offer to engine ``e``
att_cmd_ready       6              in      ``cmd_ready`` of engine ``e``
att_cmd_desc        512            out     the offered sub-command (shared)
att_cmd_tag         4              out     the ATTN's queue slot
att_cpl_valid       6              in      ``cpl_valid`` of engine ``e``
att_cpl_status      48             in      ``cpl_status`` of engine ``e``
att_req_* att_rsp_* (client port)  both    one scratchpad lane, shared with the
                                           SELECT engine's client ``sel`` through
                                           ``nh_attn_spmux`` (sequencer first)
flt_*               (event port)   out     the sequencer's fault event port
att_flag_valid      1              in      pulse: ATT_FLAG result (vector unit)
att_flag            MAX_HEADS      in      flagged rows (vector unit)
ftab_loaded         4              in      loaded function-table regions
                                           (vector unit, registered level)
imp_cleared         1              in      tables cleared or loaded in this job
imp_layer_done      1              out     pulse: an ATTN with IMP_EN completed
                                           with OK
kl_base, kl_shift   as SELECT      in      registers KL_BASE and KL_SHIFT
=================== ============== ======= ======================================

The vector unit drives ``att_flag_valid``, ``att_flag`` (ATT_FLAG) and
``ftab_loaded`` (the loaded bits of its function table, flops);
``nh_npu_top`` wires them to the sequencer.

Common cells
------------

Every unit builds on these cells of ``rtl/common`` (parameters in
parentheses; all have ``clk`` and synchronous active-high ``rst`` unless
marked combinational):

==================== ============================================================
Cell                 Ports
==================== ============================================================
nh_sync2 (W)         ``d`` (W, foreign domain), ``q`` (W): two-flop synchronizer
nh_reset_sync        ``rst_n_async`` in, ``rst`` out: asynchronous assert is not
                     used; the reset leaves the synchronizer after two edges
nh_cdc_req_ack (W)   source side ``s_clk``, ``s_rst``, ``s_valid``, ``s_ready``,
                     ``s_data`` (W); destination side ``d_clk``, ``d_rst``,
                     ``d_valid`` (pulse), ``d_data``; response path ``d_ack``
                     (pulse), ``d_ack_data`` (W), back to ``s_ack`` (pulse),
                     ``s_ack_data``. One transfer in flight; toggles cross
                     through nh_sync2; data is held stable while it crosses.
nh_fifo_flop         (W, DEPTH) ``s_valid``, ``s_ready``, ``s_data``, ``m_valid``,
                     ``m_ready``, ``m_data``, ``count``
nh_fifo_ram          (W, DEPTH) same ports as nh_fifo_flop, storage in
                     nh_ram_1r1w, output registered
nh_skid_buf (W)      ``s_valid``, ``s_ready``, ``s_data``, ``m_valid``, ``m_ready``,
                     ``m_data``; full throughput, ``s_ready`` from a flop
nh_clock_gate        ``clk``, ``en``, ``test_en``, ``gclk`` (latch-based model)
nh_dup_reg           (COPIES, W, RESET) ``en``, ``d`` (COPIES*W), ``q``
                     (COPIES*W): a register per copy, each kept as its own flop
nh_delay_line        (W, DEPTH) ``in_valid``, ``in_data`` (W), ``out_valid``,
                     ``out_data``: DEPTH registers, data loaded with its valid
nh_fifo_rf           (W, DEPTH) same ports as nh_fifo_flop; gated entry clocks,
                     one-hot head pointer
nh_rf_1r1w           (WORDS, W) same ports as nh_ram_1r1w; up to 4,096 bits a
                     clock-gated flop register file, above it nh_ram_1r1w
nh_rd_tag_dl         (TAG_W, DL) ``abort_req``, ``take``, ``take_tag``, ``grant``,
                     ``infl``, ``due``, ``due_tag``, ``busy``: the tag delay line
                     of one scratchpad read lane (``due`` valid in the cycle
                     of the read's response, DL cycles after its grant)
nh_axi4_slice        (ADDR_W, DATA_W, ID_W) ``s_axi_*`` and ``m_axi_*`` of all five
                     channels: one skid buffer per channel
nh_axil_slice        (ADDR_W) ``s_axil_*`` and ``m_axil_*``: one skid buffer per
                     channel
nh_arb_rr (N)        ``req`` (N), ``grant`` (N, one-hot, combinational from req
                     and the pointer), ``advance`` (move the pointer past the
                     granted requester)
nh_arb_prio_rr       (N, PW) ``req`` (N), ``prio`` (N*PW), ``grant`` (N, one-hot),
                     ``advance``: highest priority wins, round robin within it
nh_parity (W)        combinational ``data`` (W) to ``parity`` (even: XOR of bits)
nh_prefix_sum (N, W) combinational ``in`` (N*W) to ``out`` (N*W), inclusive sum,
                     log-depth
nh_lzc (W)           combinational ``in`` (W) to ``count``, ``all_zero``
nh_ram_sp (WORDS, W) ``ce``, ``we``, ``addr``, ``wdata``, ``rdata``: one port,
                     ``rdata`` valid the cycle after a read, held otherwise
nh_ram_1r1w          (WORDS, W) ``wr_en``, ``wr_addr``, ``wr_data``, ``rd_en``,
                     ``rd_addr``, ``rd_data`` (next cycle)
nh_secded_enc        combinational ``data`` (64) to ``code`` (72), Hsiao (72,64):
                     data in bits 63:0, check bits in 71:64
nh_secded_dec        combinational ``code`` (72) to ``data`` (64, corrected),
                     ``sbe`` (single-bit error corrected), ``dbe`` (uncorrectable),
                     ``syndrome`` (8)
==================== ============================================================
