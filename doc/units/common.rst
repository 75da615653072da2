Common cells
============

The cells of ``rtl/common`` that every unit builds on. Ports are those of
the "Common cells" table of :doc:`../interfaces`; every sequential cell has
``clk`` and a synchronous active-high ``rst`` (control state only; storage
is not reset). The RAM wrappers and the SECDED cells are described with
the scratchpad (:doc:`spad`).

Checkers in ``dv/assertions`` (``nh_<cell>_chk.sv``) hold the concurrent
assertions and are attached to every instance of their cell by
``nh_common_binds.sv`` (bind by module name).

Synchronization
---------------

``nh_sync2`` (W)
   Two flops per bit, reset to 0. ``q`` follows ``d`` after two ``clk``
   edges. Bits are synchronized independently: a multi-bit ``d`` must be a
   toggle, a Gray code or a value held stable while it crosses. A library
   synchronizer cell replaces the two flops in implementation.

``nh_reset_sync``
   ``rst`` is the inverted ``rst_n_async`` through ``nh_sync2`` (the
   synchronizer's own reset tied off). Assertion and release both take two
   ``clk`` edges; asynchronous assertion is not used, so the clock must run
   during reset.

``nh_cdc_req_ack`` (W, ACK_W)
   One transfer in flight between unrelated clocks. The source registers
   ``s_data`` on ``s_valid`` and ``s_ready`` and flips a request toggle;
   ``s_ready`` stays low until the ``s_ack`` pulse. The destination detects
   the synchronized toggle edge, registers the held data as ``d_data`` and
   pulses ``d_valid`` three ``d_clk`` edges after the toggle flips. A
   ``d_ack`` pulse registers ``d_ack_data`` and flips the acknowledge
   toggle; ``s_ack`` pulses three ``s_clk`` edges later with
   ``s_ack_data``. ``ACK_W`` (default ``W``) is the width of the response
   word, a parameter added to the specified ports. Both domains must be
   reset together.
   Checker: request stable while ``s_ready`` is low; no second request in
   flight; ``s_ack`` only for a request in flight; ``d_valid`` is a pulse;
   no ``d_valid`` before the previous request's ``d_ack``; ``d_ack`` only for
   a delivered request; ``d_data`` equals the accepted ``s_data`` and
   ``s_ack_data`` the ``d_ack_data`` of the answer.

Queues and buffers
------------------

``nh_fifo_flop`` (W, DEPTH)
   Flop storage, any ``DEPTH`` >= 1 (pointers wrap at DEPTH). Latency one
   cycle from push to ``m_data``. ``s_ready`` and ``m_valid`` are the
   inverted full and empty registers; a full FIFO refuses a push even when
   it pops in the same cycle. ``count`` is a register.

``nh_fifo_ram`` (W, DEPTH)
   Storage in ``nh_ram_1r1w`` (DEPTH words, DEPTH >= 2). The RAM read data
   is registered into a three-entry flop output queue (``nh_fifo_flop``);
   a read is issued only when the queue has room counting the read in
   flight, so ``m_ready`` does not reach the RAM address. Latency three
   cycles from a push into an empty FIFO to ``m_data``; one push and one
   pop per cycle at full throughput. ``count`` covers the RAM, the read in
   flight and the output queue and never exceeds DEPTH. A read is issued
   only for a word written in an earlier cycle, so read and write never
   collide on one address.

``nh_skid_buf`` (W)
   Output register plus skid register: one cycle of latency, full
   throughput. ``s_ready`` is a flop loaded with the inverse of the next
   skid-valid value and cleared by the reset, so it is low in the cycle
   after every reset cycle: from the second cycle of a reset, and in the
   first cycle after the reset falls. No entry is taken while the cell is in
   reset, and after it ``s_ready`` equals the inverted skid-valid register.

``nh_fifo_rf`` (W, DEPTH)
   The ports, timing and behavior of ``nh_fifo_flop`` as a flop register
   file: each entry is a register on its own gated clock (``nh_clock_gate``
   enabled by the entry's push select, no hold multiplexer), and the head
   is an AND-OR select on a one-hot read pointer register that rotates on
   each pop. Bound to the ``nh_fifo_flop`` checker.

``nh_rf_1r1w`` (WORDS, W)
   The ports and timing of ``nh_ram_1r1w`` (read registered, read before
   write). Up to the RAM wrappers' flop limit (4,096 bits) a flop register
   file: words on gated clocks, a one-hot AND-OR read into a read register
   on a clock gated by ``rd_en``; above it an ``nh_ram_1r1w`` (where the
   macro is mapped).

``nh_axi4_slice`` (ADDR_W, DATA_W, ID_W) and ``nh_axil_slice`` (ADDR_W)
   AXI4 and AXI4-Lite register slices: one ``nh_skid_buf`` per channel (AW,
   W, AR towards the manager side, B, R back), every output from a flop and
   every input into a skid buffer; one cycle per channel, full throughput,
   no reordering. Every ready output of a slice (AWREADY, WREADY and ARREADY
   towards its subordinate side, BREADY and RREADY towards its manager side)
   is a skid buffer's ``s_ready``, so it is low while the slice's reset is
   asserted and in the cycle after it. ``nh_npu_top`` places them between
   the DMA's manager ports and ``m_axi_*`` and between ``s_axil_*`` and the
   register unit.

Checkers of the three: no push when full (count at DEPTH implies
``s_ready`` low) and no pop when empty; ``s_ready`` and ``m_valid`` follow
the count; count moves by push minus pop and stays within DEPTH; an
offered entry is held stable until taken, on both sides; the popped data
equals the head of a reference queue kept in the checker; for
``nh_fifo_ram`` also that RAM data never enters a full output queue, and
for ``nh_skid_buf`` that at most two entries are held and that ``s_ready``
is low in the cycle after every reset cycle (``make formal`` proves the same
property).

Arbiters
--------

``nh_arb_rr`` (N)
   Round robin. ``grant`` is combinational from ``req`` and a mask register
   of the requesters after the last grant: the lowest masked requester
   wins, else the lowest requester. ``advance`` in a cycle with a grant
   moves the mask past the granted requester at the clock edge. A
   requester held high is granted within N advancing grants.

``nh_arb_prio_rr`` (N, PW)
   The highest priority among the requesters wins (``prio`` holds PW bits
   per requester, higher wins, PW <= 4); among the requesters at that level
   ``nh_arb_rr`` picks round robin with one pointer shared by all levels.

Checkers: ``grant`` one-hot or zero, only to a requester, never zero while
a request is pending; for ``nh_arb_prio_rr`` the granted requester has the
highest requested priority; no starvation: a requester held high (for
``nh_arb_prio_rr``: held at the highest requested level) sees fewer than N
advancing grants to others before its own.

Scratchpad read tracking
------------------------

``nh_rd_tag_dl`` (TAG_W, DL = ``NH_SPAD_RD_LAT``)
   The tag delay line of one scratchpad read lane of a client that issues
   its reads through a request register it does not own (the vector unit's
   parameter reads, ACC_C partial reads and VEC operand reads go through
   the lanes' request registers of ``nh_vec_store``). Ports: ``take`` and
   ``take_tag`` (a read and its tag taken into the request register),
   ``grant`` (that register's grant), ``infl`` (the taken read waits for its
   grant), ``due`` and ``due_tag`` (the response is due in this cycle, with
   the tag of its read), ``busy`` (a granted read is not yet answered) and
   ``abort_req``. ``take`` sets the in-flight flag and loads the tag; the
   flag stays set until the grant, at which the tag enters a line of DL
   stages whose last stage is valid exactly in the response cycle: grant in
   ``t``, ``due`` in ``t + DL``, one read per cycle. Abort clears the
   in-flight flag but not the stages, since reads already granted are still
   answered; the owners wait for ``busy`` to fall before they report idle
   or quiesced. Used by ``nh_vec_param``, ``nh_vec_acc`` and ``nh_vec_src``,
   one instance per lane. Its checker (``nh_rd_tag_dl_chk``): a read is
   taken only while none is in flight or in its grant's cycle, a grant only
   for a read in flight, the flag held until the grant or an abort, and
   ``due`` exactly DL cycles after each grant (against a reference line of
   the grants in the checker).

Combinational cells
-------------------

``nh_parity`` (W)
   Even parity: ``parity`` is the XOR of ``data``.

``nh_prefix_sum`` (N, W)
   Inclusive prefix sum modulo 2^W, Kogge-Stone: clog2(N) levels of W-bit
   adders. The caller registers the output; one level is one adder delay.

``nh_lzc`` (W)
   Leading zeros from bit W-1: a log-depth tree over the word padded to a
   power of two with ones below bit 0. ``count`` (clog2(W+1) bits) is W and
   ``all_zero`` is 1 for a zero word.

Fan-out copies and delay lines
------------------------------

``nh_dup_reg`` (COPIES, W, RESET)
   ``COPIES`` registers of ``W`` bits, copy i loaded from slice i of ``d``
   at a rising edge of ``clk`` where ``en`` is high; with ``RESET`` 1 a
   synchronous ``rst`` clears every copy, with ``RESET`` 0 there is no
   reset (the user defines ``q`` before it reads it). Each copy drives one
   share of the loads of a signal with a wide fan-out. Synthesis merges
   registers of equal inputs into one flop, which would put every load back
   on one net; each copy's register carries the ``keep`` attribute, so it
   stays a flop of its own. Used by the drain control for its per-column
   drain shift and bank select (:doc:`accum`).

``nh_delay_line`` (W, DEPTH)
   ``DEPTH`` registers in a line: ``in_valid`` and ``in_data`` come out on
   ``out_valid`` and ``out_data`` ``DEPTH`` cycles later (``DEPTH`` 0: the
   inputs themselves). The valid bits are control state, cleared by
   ``rst``; a data stage loads only when the stage before it holds a valid
   entry (the first stage: when ``in_valid`` is high), so the data of a
   bubble is not moved. Used for the operand sequencer's row and column
   skew (:doc:`opseq`, "Emitter, zero points and skew"), one instance per
   array row (``OPD_W`` bits, depth r) and per column (the B link's bits,
   depth c).

Clock gate
----------

``nh_clock_gate``
   Technology wrapper; this file is its behavioral model: a latch
   transparent while ``clk`` is low holds ``en | test_en``, and ``gclk`` is
   ``clk`` AND the latched enable, so no clock pulse is cut short. The
   latch is the only intended latch of the design; the Verilator lint
   waiver for it is in the file. A library clock-gating cell replaces the
   model in implementation.

``nh_cg_reg`` (W, ENABLE_MODEL)
   A W-bit register on a gated clock: ``q`` takes ``d`` at a rising edge of
   ``clk`` where ``en`` was high and holds otherwise, with no hold
   multiplexer. View 0 (``ENABLE_MODEL`` 0, the default: synthesis, lint,
   gate-level simulation) is an ``nh_clock_gate`` and a register on its
   gated clock. View 1 is the cycle-equivalent enable register; the
   define ``NH_CG_REG_SIM_ENABLE`` selects it (``rtl/include/nh_defs.vh``),
   and the test suite's simulation builds set it: Verilator evaluates every
   gated clock as a trigger of its own (about 5,600 in the macrocell's MAC
   array) and each gate's latch whenever ``clk`` changes, which a profile
   of the macrocell model put at about a fifth of its run time. The views
   agree at every rising edge of ``clk`` when ``en`` and ``d`` come from
   logic on ``clk`` (the gate's latch holds ``en`` from the low phase, the
   enable register samples it at the edge), which holds for every user.
   The suite simulates view 1; view 0 is simulated only by the gate-level
   runs of the synthesized netlist (``make gls-test``), and no formal proof
   compares the two views. The MAC array's registers use it; the other
   users of ``nh_clock_gate`` (register files, FIFOs) are single
   instances.

Verification status
-------------------

``make formal`` proves ``nh_fifo_flop``, ``nh_skid_buf``, ``nh_arb_rr``,
``nh_arb_prio_rr`` and ``nh_cdc_req_ack`` by k-induction for the parameter
sets listed in the formal proofs' README (``dv/formal``), with the same
properties as concurrent assertions in the bound checkers. The checkers of
``nh_common_binds.sv`` are compiled into every unit and top-level test
run, so each instance of a checked cell is checked under the traffic of
those tests; the scratchpad bench drives both arbiters and the event FIFOs
hard, and every register access crosses ``nh_cdc_req_ack``.

Cells without a user in this release: ``nh_fifo_ram``, ``nh_lzc``,
``nh_prefix_sum`` and ``nh_parity`` are not instantiated by any unit, so
no simulation exercises them. ``nh_skid_buf`` (in the AXI slices),
``nh_clock_gate`` (command processor register files, ``nh_rf_1r1w``,
``nh_fifo_rf``), ``nh_rf_1r1w`` and ``nh_fifo_rf`` (DMA) run in every
top-level test; ``nh_rf_1r1w`` and ``nh_fifo_rf`` have no formal proof.
``nh_rd_tag_dl`` (vector unit) runs in every top-level test that stores
an ARRAY tile (parameter reads) or runs a VEC; it has no formal proof.
``nh_ram_1r1w`` is used by the DMA and
``nh_ram_sp`` by the scratchpad; the SECDED cells are checked by the
scratchpad bench against its own model of the code. There is no committed
unit bench of the common cells.
