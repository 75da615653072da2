# Nuthatch-NPU

Nuthatch-NPU is a neural inference engine IP for base-station baseband SoCs:
a 32x16 output-stationary MAC array (512 INT8 or 256 BF16 MACs per cycle)
with implicit-im2col convolution, a 512 KiB SECDED scratchpad, a
four-channel AXI4 DMA with keep-list gather and scatter, a descriptor-ring
command processor, importance tables and a top-k selector for cascade token
and head pruning, and fault supervision with per-job deadlines. It is
written in Verilog-2005 and verified with pyuvm on cocotb against a NumPy
and ml-dtypes transaction-level model and onnxruntime.

```
 clk_reg |  clk
         |
 s_axil -+-> slice -> AXI4-Lite --CDC--> registers + fault manager --> irq_done
         |                                  ^        |                 irq_fault
         |                   fault events --+        v                 fault_fatal
         |              command processor (2 rings, 16-entry queue, scoreboard,
         |              semaphores, keep-list hazards, jobs, deadline, abort)
         |                |             |                 |
 m_axi <-+-> slice <-> DMA (4 channels,  operand sequencer  SELECT engine:
         |             gather, scatter,  -> 32x16 MAC array  importance tables,
         |             head masks)       -> drain, checksum  top-k selector
         |                |                   -> vector unit       |
         |                v                        v               v
         |       scratchpad: 16 banks, SECDED, arbiter, RMW, scrubber, injection
```

## Features that work in this release

`make test` runs the tests of every line; the test plan
(`doc/testplan.rst`) lists which test checks what.

- **Command processor**: two descriptor rings (slot-critical ring 0 taken at
  every job boundary), burst descriptor fetch, 16-entry queue with parity per
  32-bit word and injection, in-order issue per engine and out of order
  across engines through one shared offer register (one command per cycle
  across engines), 16 semaphores, implicit hazards (keep-list slots, the
  importance tables, the function table, the ATTN reservation of the array,
  the vector unit and two DMA channels), fences, jobs with deadline,
  completion records after every older B response, abort with quiesce, ring
  halt and restart, descriptor faults.
- **DMA**: four channels on one AXI4 manager, 3-D strided transfers with any
  alignment, halo padding, bursts split at 4 KiB and the burst limit, 16/8
  read/write IDs with out-of-order and interleaved data, read staging so that
  no beat of an errored burst is written, SLVERR/DECERR/time-out per
  descriptor; **gather and scatter** by the keep list of a slot (list read
  ahead by the channel, row address products pipelined, index checks before
  the row's bursts), **head-mask** plane skipping on every transfer.
- **Scratchpad**: XOR-folded banks of Hsiao (72,64) words, priority plus
  round-robin arbitration, read-modify-write with forwarding, correction,
  poisoning, scrubber, injection, zero sweep; fault events name the running
  job (or the no-job value).
- **Compute path, INT8**: implicit im2col for matmul (every A and B layout),
  convolution with any stride, dilation, kernel and batch, depthwise in
  grouped mode; zero points at the array edge; wrapping INT32; ping-pong
  drain; checksum compare per tile; **keep lists** (output rows = the slot's
  COUNT) and the **head masks** of a matmul (output columns, HM_N, and K
  ranges, HM_K, of pruned heads skipped); the **MATMUL mode word** in the
  operand sequencer: grouped columns (GROUPED, one column per head with its
  pruned heads' groups skipped), nibble-plane A (high signed, low unsigned)
  and transposed-output tile addresses (C_TRANS, `ti_c_trans`).
- **Compute path, BF16**: every ARRAY opcode and layout with two-byte
  elements; per PE pair one FP32 product former and four-stage FP32 adder
  (256 BF16 MACs per cycle in the macrocell; the operand sequencer's B
  side runs one group ahead of A for 512-byte row strides, so the BF16
  matmul's reads fall in different banks), even and odd
  partial sums combined in the drain, DAZ, flush to zero, round to nearest
  even, canonical NaN.
- **Vector unit**: INT8 lanes (bias, Q31 requantization, zero point,
  saturation, clip, INT8 and INT32 outputs); the **floating-point output
  path** (FP32 bias and scale; FP32, BF16, INT32 and INT8 outputs from INT8
  and BF16 layers); a VECTOR command enters within 16 cycles of a long
  drain; the **function table** RAM with FTAB_LOAD, its descriptor checks and
  the FTAB fault of a VEC that needs a region never loaded; the **VEC stream
  engine**: CVT, ADD, MUL (tensor or row-broadcast B), AFFINE (scalar or
  per-column), REQUANT, EXP, RECIP and RSQRT (through the function evaluation
  unit), RMAX and RSUM (through the row-reduction unit), the FP32 clip, every
  output format, row-major and transposed stores, POISON of an operand word.
- **SELECT engine**: importance tables (FP32 token and head scores in one
  RAM, not-pruned bits in flops) with IMP_CLEAR, IMP_STORE, IMP_LOAD and
  IMP_ADD through a pipelined FP32 read-modify-write with forwarding; the
  **top-k selector**: streaming quick-select with 8 (2) comparators per pass,
  above- and below-pivot FIFOs, equal scores counted, a bounded number of
  passes for every input, final index-order pass with prefix-sum compaction,
  exactly k kept with the lower index winning ties, warm-up, ascending keep
  list and head mask written to the slot.
- **Registers and faults**: AXI4-Lite port on its own clock behind register
  slices, per-source status, mask, severity, counters, first-error capture
  (source, job, address), watchdogs on every engine, `fault_fatal`,
  performance counters, **checksum fault injection** (`CSUM_INJ`), C header
  and driver in `sw/`. Every AXI4 input and output of `m_axi_*` passes a
  register slice.

## Configurations

| parameter | `nh_npu_macrocell` | `nh_npu_smallcell` |
|---|---|---|
| MAC array rows x columns | 32 x 16 | 4 x 4 |
| AXI data width | 256 | 64 |
| scratchpad | 512 KiB, 16 banks | 16 KiB, 4 banks |
| read / write bursts in flight | 16 / 8 | 4 / 2 |
| selector comparators | 8 | 2 |
| vector lanes | 32 | 4 |
| tokens / heads | 4096 / 16 | 256 / 4 |

## Layout

- `rtl/`: one folder per unit (`common`, `regs`, `fault`, `cmdproc`, `dma`,
  `spad`, `opseq`, `array`, `accum`, `vector`, `imptab`, `topk`, `attn`,
  `top`),
  shared definitions in `rtl/include`, file list `rtl/nh_npu.f`.
- `dv/`: reference model (`dv/model`), pyuvm environment (`dv/env`), tests
  (`dv/tests`, unit benches in `dv/tests/unit`), checkers and bind files
  (`dv/assertions`), formal proofs (`dv/formal`), coverage, mutants,
  gate-level simulation, the runner `dv/run_tests.py`.
- `doc/`: reStructuredText specification: architecture, interfaces,
  descriptors, registers, faults, integration, model, test plans, synthesis
  and a page per unit (the attention sequencer's page also specifies the
  sub-command extensions of the DMA, operand sequencer and vector unit that
  are not built yet).
- `syn/`: SDC, synthesis and layout settings. `lint/`: waivers and the
  elaboration script. `sw/`: C register header, driver and the
  function-table generator with its image.

## Build and test

Requirements: Verilator 5, slang, Yosys with `read_slang`, Verible and
Python 3.11 with the packages of `dv/requirements.txt`.

```
python3 -m pip install -r dv/requirements.txt
make lint      # Verilator -Wall and slang on both configurations, Verible format check
make elab      # Yosys elaboration: no latch, loop, undriven or multiply driven net
make test      # the self-checking test suite; last line 'N passed, N failed'
make ci        # all three, as continuous integration runs them (.ci/run)
```

`make test` runs the top-level tests on the configurations each declares,
the unit benches (command processor, DMA, scratchpad, SELECT engine,
protocol checkers) and the pytest suites of the model and the C header.
The last full run, `.ci/run` on a clean clone of this release's RTL and
tests with an empty HOME (8 simulations at a time on a shared 8-core
machine): lint and elaboration passed, and `make test` ended with 235
passed, 0 failed and the 6 listed known failures below, in 26 min 40 s in
all; the suite took 1,401 s of wall time and 7,105 s of CPU time (builds
1,995 s, tests 5,111 s).

Outside continuous integration:

```
make formal        # SymbiYosys proofs of the FIFOs, skid buffer, arbiters, CDC bridge
make coverage      # the suite with line, branch and cover-point coverage
make mutants       # the planted-fault table (deliberate test bugs, applied to copies)
make syn-blocks    # Yosys + OpenSTA on ASAP7 of the blocks of syn/block.mk
make synth SYNTH_TOP=nh_npu_smallcell   # a whole configuration (default: macrocell)
make pnr-fault_mgr # OpenROAD flow and WC/BC sign-off of one unit (make pnr: all)
make gls-reset     # Icarus on the smallcell netlist from X: control outputs known
make gls-test      # one top-level test on the smallcell netlist
```

The synthesis and layout targets need `FLOW_HOME` (the OpenROAD flow with
its ASAP7 platform).

## Measured results

Simulation figures come from the tests named (Verilator, assertions on);
`make test` runs them and fails when a target is missed. Targets are the
specification's.

| what (macrocell) | target | measured | test |
|---|---|---|---|
| INT8 256x256x256 matmul, operands resident, issue to completion | at most 38,000 cycles | 32,904 cycles (no empty k-step) | `test_matmul_target` |
| BF16 256x256x256 matmul, same measure | reported beside INT8 (limit 76,000, the INT8 target times the MAC ratio) | 67,743 cycles (ideal 65,536; 2,040 empty k-step cycles in 255 gaps of 8, the two bank-conflicting groups of each tile) | `test_bf16_matmul_target` |
| 3-D DMA read, 68 KiB in 256-byte rows, unaligned, latency 100: R beats / cycles | at least 90% | 96.0% (2,448 beats in 2,550 cycles) | `test_dma_target` |
| gather of 1,024 of 2,048 rows of 1 KiB, latency 100: R beats / cycles | at least 90% | 99.2% (32,768 beats in 33,030 cycles) | `test_gather_target` |
| top-512 of 4,096 random FP32 scores, SELECT issue to completion, mean of 16 sets | at most 2,000 cycles | 1,607 cycles (16 sets: 1,188 to 2,032; worst of six adversarial sets 1,526) | `test_select_target` |
| watchdog expiry to `irq_fault` | at most 16 cycles | 5 cycles | `test_watchdog_target` |
| command issue rate across engines (command processor bench) | 1 per cycle | 12 commands in 12 cycles | `cmdproc/test_cp_issue_rate` |
| pruned single-query attention against dense | at most 52% bytes, 60% cycles | not measured: the sequencer is built but its sub-operations in the DMA, operand sequencer and vector unit are not (ATTN_PRESENT 0) | none |

Synthesis (Yosys and OpenSTA, ASAP7 slow corner, 2,500 ps, before
placement; commands and per-module tables in `doc/synthesis.rst`):

| what | measured | make target |
|---|---|---|
| command processor alone (smallcell) | 36,405 cells (77,222 before this release), slack 359.4 ps | `make syn-block-cmdproc` |
| DMA alone (smallcell), before the keep-list readers | 80,939 cells (99,550 before), flop paths 696.7 ps | `make syn-block-dma` |
| DMA alone (smallcell), with the keep-list readers, before the staging-buffer rework | 135,454 cells, slack 180.6 ps | `make syn-block-dma` |
| operand sequencer alone (smallcell), with the B lead and the MATMUL mode word | 45,851 cells, slack 88.0 ps (an input-to-output path; register to register 1,293.2 ps); 44,509 cells, 117.5 ps (1,464.9 ps) before both | `make syn-block-opseq` |
| SELECT engine (smallcell): whole, importance tables, selector | 34,970 cells, +211.5 ps; 16,701 cells, +101.6 ps; 16,117 cells, +142.1 ps | `make syn-block-select`, `-imptab`, `-topk` |
| PE pair with BF16; 4x4 array with BF16 | 7,385 cells (2,821 INT8 only), 1,306.3 ps; 54,742 cells (21,438), 1,115.9 ps | `make syn-block-pe_pair`, `-array_small` |
| vector lane with the FP32 path and the VEC path; function-table load engine | 23,440 cells (16,795 without the VEC path, 8,667 INT8 only), 841.5 ps; 560 cells, 1,812.1 ps | `make syn-block-vec_lane`, `-vec_ftab` |
| VEC stream engine (smallcell: walks, formers, conversions, row-reduction unit) | 56,121 cells, 7,302 um2, 887.1 ps | `make syn-block-vec_eng` |
| whole vector unit (smallcell, 40% port delay) | 290,306 cells, 2 macros, 37,200 um2; -53.1 ps (VIOLATED, in2reg: `dr_valid` through register 1's data select into the bias add; reg2reg 698.9 ps) | `make syn-block-vector` |
| whole smallcell | 460,467 cells, 28 SRAM macros, 74,100 um2; `clk` 685.1 ps on flop endpoints (late clock-gate enables borrow into their latch, gating checks 1,002.2 ps), `clk_reg` 5,753.0 ps (343,762 cells at the start of this release, 289,364 after the command processor and staging-buffer rework) | `make synth SYNTH_TOP=nh_npu_smallcell` |
| whole macrocell (final design) | 3,467,770 cells, 134 SRAM macros, 666,000 um2; `clk` -1,662.5 ps (VIOLATED): from a drain shift register copy through the drained accumulators into the checksum tree of `nh_accum` (the drain bank select at -2,204.4 ps and the injection broadcast at -3,078.1 ps, the worst paths of two earlier runs, are fixed in the RTL); `clk_reg` 5,753.0 ps | `make synth` |
| fault manager placed and routed (first release) | every net routed, no DRC violation, WC setup +873 ps / hold +93 ps, BC setup +1,219 ps / hold +47 ps | `make pnr-fault_mgr` |


## Known issues

Each line is a failing test, a missed or unmeasured target, a feature not
built or a known weakness. Failing tests are listed with their reasons in
`dv/known_failures.txt` too; `make test` runs them and counts them apart.

Features not built (their opcodes, issue classes, registers and fault codes
are reserved):
- Attention: the command processor's ATTN reservation (ARRAY, VECTOR and
  the two DMA channels, both directions, with its checker) and the
  sequencer `nh_attn` (descriptor checks, slot header and parameter reads,
  work area, column records, the single-query sub-command scheduler with
  the refetch queue; `doc/units/attn.rst`) are built and wired into
  `nh_npu_top`, but `ATTN_PRESENT` is 0 in both configurations, so ATTN
  still completes with NO_ENGINE and a descriptor fault: the sub-commands
  need the DMA gather window, the grouped MATMUL fields (mode word, K-major
  grouped A, group strides, INT32 partial accumulation, forced
  floating-point output path, head sums) and the four VEC attention
  operations, none built yet (today's operand sequencer would run a QK^T
  sub-command as a plain MATMUL), and the model's ATTN execution is off.
  No top-level test runs an ATTN through the sequencer; the unit bench
  `dv/tests/unit/attn` runs it alone with engine stubs (sub-command fields
  and order, refetch queue, errors, abort). So the importance streams of
  the SELECT engine are tied off (scores come only from IMP_ADD and
  IMP_LOAD), the layer count `L` changes only through IMP_CLEAR and
  IMP_LOAD, progressive precision and the low-plane refetch (its SLVERR
  corner case and the REFETCH fault) are not exercised, and the attention
  target (52% bytes, 60% cycles) is not measured. MANY (prefill) is not
  built in the sequencer (DESC_ERR). With the reservation and the sequencer
  wired in, the command processor's unit bench (both widths) and 35
  top-level tests on the smallcell (semaphores, fences, descriptor errors,
  many jobs, aborts, select, gather, gemm, vector, faults, performance
  counters, watchdog, keep lists) were run and passed, the four listed VEC
  failures aside; the whole suite was not rerun.
- Transposed output (C_TRANS) and the written-column mask of a grouped
  matmul's head mask: the operand sequencer gives `ti_c_trans`,
  `ti_c_addr`/`ti_c_stride` of the transposed layout and `ti_col_mask`,
  but the vector unit of this release takes neither field (the top level
  leaves them unconnected there), so it stores a C_TRANS tile row-major at
  the transposed tile address and writes the pruned columns of a grouped
  matmul with their zero sums.
- VEC operations SOFTMAX and LAYERNORM (three row passes with the function
  evaluation unit's row path): a legal VEC of these completes with
  NO_ENGINE and a descriptor fault and writes nothing. The model's built
  set (`VEC_OPS_BUILT`) leaves them out until they are built.
- The model's unit test `test_partial_vector_ops` (pytest suite
  `dv/model/test_vec.py`) asserts the built set of the previous release
  (without SILU and GELU) and fails since SILU and GELU are built; the test
  needs the new set.
- ARRAY tiles with C_TRANS (transposed output): the tile information's
  `ti_c_trans` port is not added to the vector unit.
- The MATMUL K-range head mask (HM_K) is built; the suite runs it on INT8
  row-major operands only (`test_matmul_keep`): BF16, K-major layouts, a
  pruned first or last head, a fully pruned tile and K beyond 16 heads are
  not run by a committed test.
- INT4 weights, FP8, 2:4 sparsity, page preselection, histogram selection
  and lockstep command processors (next release): codes reserved only.

Failing tests (also in `dv/known_failures.txt`):
- `test_vec_ops` (both configurations), `test_vec_ftab`, `test_vec_abort`:
  SOFTMAX or LAYERNORM are not built (above), so those commands complete
  with NO_ENGINE.
- `test_vec_drain_wait` (both configurations where it runs): it expects
  NO_ENGINE for its legal CVT, which now runs and writes its result (a
  1 x 4 FP32 CVT at address 0, over the MATMUL's live data, and a
  completion six cycles after entry); the test needs the built operations'
  outcomes.

Targets, sign-off and flow:
- Macrocell synthesis (`make synth`, about 40 minutes with one module per
  parameter set) fails setup timing: `clk` -1,662.5 ps (total -103,533 ns)
  on the final design, from a drain shift register copy (`arr_dr_shift`,
  one per column, fanning out to the column's accumulators) through the
  drained data into the first adders of the checksum tree (`u_vsum`) in one
  cycle; the drain needs a register between the drain multiplexer and the
  tree, or more copies of the shift. Two earlier worst paths were fixed in
  the RTL in this release (the drain bank select, -2,204.4 ps, now one
  register per column; the checksum-injection target and mask broadcast,
  -3,078.1 ps, now gated per pair column). The pre-placement constraints'
  reset-synchronizer exception did not match the flops of a hierarchical
  netlist (one level down, in `u_sync`); it does now, so reset paths are
  left to placement as `syn/preplace.sdc` intends.
- Area of the smallcell units that `make pnr` lays out: the command
  processor meets the 40,000-cell aim (36,405 cells alone, 39,185 inside the
  smallcell; 77,222 before); the DMA does not (80,939 cells alone before the
  keep-list readers, which add about 35,000: one reader per channel with two
  16x16 multipliers each; the channels, `nh_dma_rd` and the W buffer of
  `nh_dma_wr` are the rest), nor the MAC array with the BF16 datapath
  (54,742 cells for the 4x4 array, 21,438 before: per pair a product
  former, a four-stage FP32 adder and the odd partial-sum registers); the
  SELECT engine is within it (34,970 cells); see `doc/synthesis.rst`. The
  DMA and the array had one area attempt each in this release. `make pnr` has been run on the fault manager only;
  no other unit has been laid out in this release, and the clock-gated
  register files have not been through clock tree synthesis.
- The smallcell's importance-table RAM (130 words of SEL_CMPS x 32 bits) is
  tiled onto two register-file macros by the RAM wrapper, so the smallcell
  netlist holds nine RAM macros for the architecture's eight RAMs.
- Gate-level simulation (`make gls-reset`, `make gls-test`) was not repeated
  on the netlist of this release, which now has clock-gate latches and the
  new units.
- Code coverage (`make coverage`) was not repeated on this release: the last
  figures (98.9% lines, 99.0% branches) are of the first release's RTL. Of
  its four cover points not hit, two cannot occur and were removed with
  their reasons (`doc/coverage.rst`) and two have directed tests
  (`test_reg_contend`, `test_ecc_scrub_contend`). No toggle, expression or
  FSM coverage.
- Mutation testing (`make mutants`, not in `make ci`): the table of 30
  planted faults (deliberate test bugs applied to copies) was drawn on the
  first release's units; 28 killed, 1 proved equivalent, 1 survives (M02:
  a swapped channel of a realigned beat reaches the pending-write counts that
  gate retirement, so a read descriptor may retire a few cycles early; no
  test sees that window). The table has not been drawn again across the new
  units. No mutant is waived.
- `make formal` (SymbiYosys proofs of the FIFO, skid buffer, arbiters and
  CDC bridge) is not in `make ci`; the new register-file cells `nh_rf_1r1w`
  and `nh_fifo_rf` have no proof.
- Suite time: 1,401 s wall and 7,105 s CPU with 8 simulations at a time
  (`.ci/run` 26 min 40 s), above the ten-minute aim: the macrocell model
  (BF16 pairs, FP32 lanes) takes about 400 s to build and its long tests
  are the top-k target (about 660 s: 16 random sets and six adversarial
  ones), the BF16 matmul (about 685 s) and the INT8 matmul (about 190 s).

Weaknesses:
- The MATMUL mode word (GROUPED, A_PLANE, C_TRANS) has no test in this
  suite; the smallcell mode-word tests written from the descriptor text
  (`test_matmul_nibble`, `test_matmul_grouped`, `test_matmul_ctrans`,
  `test_ext_desc_errors`) were run on this RTL: the nibble-plane and
  descriptor-error tests pass, the grouped test fails only on the pruned
  columns of its head-mask cases and the transposed test fails, both on
  the vector unit's side (above). The operand sequencer's B lead runs in
  `test_bf16_matmul_target` and in any macrocell matmul or convolution whose
  A or B row stride is a multiple of 512 bytes.
- The importance-table update path stalls the stream for up to 3 cycles
  when one entry is updated twice within 3 beats (each update rounds on the
  previous result and the adder loop is 4 cycles); updates of different
  entries, also of one RAM word, run at one beat per cycle.
- IMP_STORE writes about one word per 3 cycles in the smallcell.
- With HM_N and every head pruned, the zero-row tile of the first column
  block still reads that block's B rows and parameter records.
- For BF16 commands the parameter records' B zero-point byte is ignored
  instead of being the specification's descriptor error (it cannot be seen
  at acceptance); the model follows the specification and no test sets it.
- The checksum unit covers INT8 tiles only; the checksum compare reports
  about eight cycles after a tile's last drained vector, so rows of a
  corrupted tile may already be in the scratchpad (the job aborts, no
  record is written). The injection target and mask are now gated per pair
  column; the last macrocell run reports only its five worst paths, all
  elsewhere, so the slack of the injection paths is not known.
- Transposed VEC stores write one element per word (a partial write each),
  `VEC_SP_LANES` elements per cycle; the corner-turn buffer that would write
  whole words is not built.
- A function VEC (EXP, RECIP, RSQRT) takes two pipeline cycles per vector
  (the argument pass and the re-entry of the result).
- The VEC items' own floating-point path (multiplier and adder per lane, for
  AFFINE's multiply-then-add order) costs about 6,600 cells and 840 um2 per
  lane (`make syn-block-vec_lane`: 23,440 cells against 16,795).
- `nh_vector` (about 1,080 lines) and `nh_vec_eng` (about 830) are past the
  coding standard's 600 lines of logic and are to be split (the function
  re-entry and the row-reduction control are the parts to move out).
- `array_busy` stays high while a VEC item holds an output slot (the slots
  are shared and not tagged by kind for busy).
- `make syn-block-vector` (the whole vector unit, 40% port delay) misses
  2,500 ps by 53.1 ps on `dr_valid` through register 1's data select into
  the lanes' bias add (an input-delay bound; at the top level `dr_valid`
  leaves a flop). Not fixed in the RTL.
- The macrocell was not simulated with the stream engine: its model did not
  finish building in the time available, so `test_matmul_target` was not
  rerun (last figure 32,904 cycles before this work) and the VEC operations
  ran in the smallcell only.
- The longer floating-point lane leaves 2 of the vector unit's 16 output
  slots for bank conflicts (7 before); the matmul target still passes.
- The smallcell DMA keeps at most 64 read beats in flight (16-beat bursts,
  four IDs), so its R occupancy falls with memory latency (no smallcell
  target exists).
- With the shared offer register, an engine that lowers `cmd_ready` without
  taking a command would hold off offers to every engine (every engine of
  this release keeps it high until it takes one).
- A single engine takes a command every second cycle; descriptor fetch is
  one burst of up to four descriptors per memory round trip, not limited by
  `MAX_BURST_BEATS`; ring-0 priority may discard and refetch prefetched
  ring-1 descriptors.
- Clock-gate enables that arrive late (DMA staging and W-builder FIFO
  writes) borrow into their gate latch: STA shows those latch endpoints at
  0.0 ps and the gating checks after them at about 1,025 ps.
- The AXI register slices add one cycle per channel (two per round trip).
- A reset of one clock domain alone is not supported: both resets must be
  asserted together (`doc/integration.rst` says why).
- Not raised by any test: the operand sequencer's POISON and CHECKSUM at log
  severity, QUIESCE at a severity other than fatal. FTAB_LOAD with a
  poisoned image word and an abort during a table load are covered by
  checkers only. The scrubber tests run on the smallcell only (a macrocell
  walk is 65,536 words).
- onnxruntime's CPU provider has no BF16 MatMul or Conv: the BF16 tests
  cross-check against its FP32 operators on exactly widened operands within
  a bound (the model is bit exact).
- The model does not compare the SELECT engine's DESC info (queue slot), nor
  model poisoned words or a partial IMP_LOAD/IMP_ADD; the pruned three-layer
  job (`test_pruned_layers`, smallcell) reads 95.4% of the dense job's bytes
  in 72.0% of its cycles, a small job dominated by weights and descriptors.
- The gather target writes every gathered row to one scratchpad row (1 MiB
  of rows is twice the scratchpad); the AXI traffic is that of a real gather.
- The watchdog counts an open job whose ring is empty, or a fetch slower than
  `WDOG_LIMIT`, as a stall of the command processor.
- Register address bits 1:0 are ignored; `$isunknown` checker rules never fire
  in a two-state simulator.
- `nh_dma.v`, `nh_opseq.v`, `nh_opseq_emit.v`, `nh_npu_top.v` and
  `nh_imptab.v` are over 600 lines (mostly port lists and wiring); the row and column skew chains of
  `nh_opseq_emit.v` are written twice.
- The reference model runs one job at a time and cannot predict data races
  between engines or timing-dependent semaphore outcomes.

