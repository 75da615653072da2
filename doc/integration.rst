Integration
===========

This page is for the SoC integrator: what to instantiate, how to clock and
reset it, what it needs from the interconnect and from the technology, and
how software brings it up. The port list is that of :doc:`architecture` and
:doc:`interfaces`; the register map is :doc:`registers`.

Deliverables
------------

========================== ===================================================
Item                       Where
========================== ===================================================
RTL, Verilog-2005          ``rtl/``, one folder per unit
Shared definitions         ``rtl/include/nh_defs.vh`` (fields, opcodes, fault
                           codes), ``rtl/include/nh_regs.vh`` (register map),
                           ``rtl/include/nh_secded.vh`` (check-bit masks)
File list                  ``rtl/nh_npu.f`` (both configurations; include
                           directory first)
Configuration wrappers     ``nh_npu_macrocell`` and ``nh_npu_smallcell``
                           (``rtl/top``); they set parameters only
Constraints                ``syn/nh_npu.sdc`` (see :doc:`synthesis`)
Software                   ``sw/nh_npu_regs.h`` (register header),
                           ``sw/nh_npu.h`` and ``sw/nh_npu.c`` (driver)
========================== ===================================================

Instantiate one of the wrappers, or ``nh_npu_top`` with a parameter set
that passes its elaboration checks (AXI data width 64, 128 or 256; an ID
width wide enough for the read and write ID pools plus the command
processor's ID; vector lanes a multiple of the array columns; a power of two
number of scratchpad banks).

Clocks
------

``clk``
   Core clock, 400 MHz in the reference flow. Every port except the
   AXI4-Lite port and ``rst_reg_n`` is synchronous to it.
``clk_reg``
   Register-port clock, 100 MHz in the reference flow, unrelated to
   ``clk``. Only ``s_axil_*`` and ``rst_reg_n`` belong to it.

The only crossing between the two is the register access bridge
(``nh_reg_bridge`` over ``nh_cdc_req_ack``): one access in flight, request
and acknowledge through two-flop synchronizers (``nh_sync2``), address and
data held stable in their source register while they cross. A CDC tool
should find exactly these synchronizers. The held words have no
synchronizer of their own: the request word (``s_data_reg``, clk_reg, to
``d_data_reg``, clk; 49 bits) and the response word (``d_ack_data_reg``,
clk, to ``s_ack_data_reg``, clk_reg; 33 bits) of ``u_bridge/u_cdc`` are
right only if they arrive before their toggle has passed the two
synchronizer flops and the edge detect, about two destination periods.
``syn/nh_npu.sdc`` therefore bounds every path between the two clocks
(these words and the two toggles into their synchronizers) to one
destination period of data path delay, without clock latency
(``set_max_delay -ignore_clock_latency``, OpenSTA's form of
``-datapath_only``: 2,500 ps into ``clk``, 10,000 ps into ``clk_reg``),
and leaves hold unchecked across the crossing; an integrator's own
constraints need the same bounds. Any ratio of the two clocks works; the top-level tests
run register clock periods of 4 core periods by default and, in the tests
that draw or change the ratio, between 0.5 and 8 core periods with a random
phase (:doc:`testplan`).

Resets
------

``rst_n`` and ``rst_reg_n`` are active low and may be asserted
asynchronously; each is synchronized in its own domain by
``nh_reset_sync``, and every flop inside uses synchronous reset. Hold each
reset for several cycles of its own clock with the clock running (the
tests hold the core reset for 24 core cycles and the register reset
for 6 register cycles).

Both resets must be asserted together: each reset input low for at least
three cycles of the slower clock while the other is low, so that the two
synchronized resets overlap. The AXI4-Lite manager that drives
``s_axil_*`` must be reset with them. A reset of one domain alone is not supported. The register
bridge crosses each access with a request toggle and an acknowledge toggle
(:doc:`units/regs`); a core reset alone returns the core side's toggles and
synchronizers to zero while the register side keeps its own, so depending
on the phase at that moment an access in flight is lost (the register port
never answers it and the manager waits for ever), is delivered a second
time (a repeated write of a W1C, doorbell or abort register), or a later
access is answered with the data of an earlier one. A register reset alone
likewise drops the port's response while the core may still complete the
write. The design therefore offers no per-domain reset; the reset test of
the suite (test_reset_traffic) asserts both resets together in the middle of
memory traffic.

After ``rst_n`` is released the scratchpad writes a zero word with valid
check bits to every word, all banks in parallel (``SPAD_KB*128 /
SPAD_BANKS`` cycles: 4,096 in the macrocell, 512 in the smallcell).
``STATUS.INIT_DONE`` reads 1 when it has finished; the command processor
fetches nothing before that.

AXI4 manager (``m_axi_*``)
--------------------------

* Data width ``AXI_DATA_W`` (256 macrocell, 64 smallcell), 40-bit
  addresses, INCR bursts only, ``AxSIZE`` always the full data width,
  bursts never cross a 4 KiB boundary; a DMA burst is at most
  ``min(MAX_LEN + 1, MAX_BURST_BEATS)`` beats (``MAX_LEN`` from the
  descriptor; ``MAX_BURST_BEATS`` is 256 in the macrocell and 16 in the
  smallcell), and a descriptor fetch burst of the command processor is at
  most four descriptors (256 bytes).
* IDs: a pool of ``RD_BURSTS`` read IDs and ``WR_BURSTS`` write IDs for
  the DMA plus one ID of the command processor. Read data may return in
  any order across IDs and interleaved; the interconnect must keep the
  beats of one ID in order, as AXI4 requires.
* Write data follows write-address order; a burst's data is staged before
  its AW is issued, so ``WVALID`` never drops inside a burst for lack of
  data.
* ``AxLOCK``, ``AxCACHE``, ``AxPROT`` and ``AxQOS`` are constants of the
  DMA (see :doc:`units/dma`).
* Every response is used: SLVERR and DECERR are reported per descriptor
  and per fetch or record write (:doc:`faults`); a burst without a response
  within the programmed response time-out is a time-out fault.
* Port timing: every output comes from a flop, ``AWREADY``/``WREADY``/
  ``ARREADY`` inputs and ``BREADY``/``RREADY`` outputs included, and every
  input is captured by a register slice (one skid buffer per channel)
  before any logic of the DMA sees it, so the port needs no combinational
  budget on the interconnect side beyond a flop's setup and clock-to-output
  time. Latency through the slice: one core cycle per channel in each
  direction (AW, W, AR out; B, R in), two cycles more per read or write
  round trip than the DMA alone. Throughput is one beat per cycle on every
  channel, so the read and write bandwidths are those of the DMA.

AXI4-Lite subordinate (``s_axil_*``)
------------------------------------

32-bit data, 12-bit addresses, one access at a time, AW and W in either
order, back-pressure on every channel; unmapped offsets answer SLVERR.
Port timing as for the AXI4 port: a register slice in the ``clk_reg``
domain registers every input and every output, ready signals included, and
adds one register cycle per channel: a write (AW and W in parallel, then
B) or a read (AR, then R) takes two register cycles more than without the
slice.

In reset: the slice is reset by the synchronized register reset, which
falls two ``clk_reg`` edges after ``rst_reg_n`` rises. ``AWREADY``,
``WREADY`` and ``ARREADY`` (flops) are low from the second ``clk_reg``
edge of that reset until one register cycle after it falls, so the port
takes no handshake while its logic is in reset: a manager may drive
``ARVALID``, ``AWVALID`` or ``WVALID`` from any edge after ``rst_reg_n``
rises, and every access it offers is taken and answered. With
``rst_reg_n`` rising just after a ``clk_reg`` edge, the earliest handshake
is at the fourth edge after it (the reset synchronizer takes two edges, the
ready flops one more). The same holds for the
``m_axi_*`` slice on ``clk``: its ``BREADY`` and ``RREADY`` are low
while the core reset is asserted and in the cycle after it.

Interrupts and fatal fault
--------------------------

``irq_done``, ``irq_fault`` and ``fault_fatal`` are registered level
outputs in the core domain. ``irq_done`` and ``irq_fault`` follow
``IRQ_STATUS AND IRQ_MASK`` and the fault status with ``FLT_MASK``; software
clears them by writing one to the status bits. ``fault_fatal`` stays high
until ``rst_n``: connect it to the SoC's fault collection (a fatal fault
means the block could not reach a clean idle). Synchronize the outputs
into the interrupt controller's clock domain if it is not ``clk``.

RAMs
----

All storage arrays sit behind ``nh_ram_sp`` (one port) and ``nh_ram_1r1w``
(one write, one read port). An array of at most 4,096 bits is built from
flops; a larger one is where the technology's macro is instantiated, with a
behavioral model for simulation. The RAMs have no write mask and no reset;
contents are undefined until written (the scratchpad's initialization sweep
writes every word). For the reference flow the arrays are mapped to the
ASAP7 platform's fakeram macros (see :doc:`synthesis`); for another
technology, replace the marked branch of the two wrappers.

Clock gates: the flop register files (the command queue's entries, the
fetch staging slots and scheduler attributes of the command processor,
``nh_rf_1r1w`` for the DMA's read staging buffer in the smallcell,
``nh_fifo_rf`` for three DMA FIFOs) clock each word through
``nh_clock_gate``, a latch transparent while the clock is low and an AND
gate. The reference flow maps that model to the library's latch and AND
cells (the platform excludes its integrated clock-gating cells); for
another technology replace the model by the library's clock-gating cell.
``test_en`` is tied low (no scan in this release). Clock tree synthesis
must balance the gated clocks with the free-running one.

Software bring-up
-----------------

The sequence of ``nh_npu_init`` and ``nh_npu_ring_setup`` in ``sw/nh_npu.c``:

1. Read ``ID`` (``0x4E484E50``) and ``VERSION``; read ``CFG0`` to ``CFG3``
   for the configuration.
2. Poll ``STATUS.INIT_DONE``.
3. Clear stale fault and interrupt status, program ``IRQ_MASK``,
   ``FLT_MASK``, the severities (``FLT_SEV0``, ``FLT_SEV1``), the watchdog
   limit (``WDOG_LIMIT``), the AXI response time-out (``AXI_TIMEOUT``) and
   the abort drain limit (``QUIESCE_LIMIT``).
4. For each ring: base address (64-byte aligned), size in descriptors,
   enable; then set ``CTRL.ENABLE``.
5. Write descriptors into the ring and write the producer index (doorbell).
   The consumer index advances as descriptors retire; ``JOB_END`` writes the
   completion record and raises ``irq_done`` when enabled.
6. On ``irq_fault``: read ``FLT_STATUS`` and the first-error capture; an
   aborted job has halted its ring: restart it with the restart bit of
   ``RINGn_CTRL``.

Descriptor encoders for test and bring-up software are in the reference
model (``dv/model/nh_desc.py``); the formats are :doc:`descriptors`.
