# Nuthatch-NPU

Nuthatch-NPU is a neural inference engine IP for base-station baseband SoCs:
a 32x16 output-stationary MAC array (512 INT8, 1,024 INT4-weight or 256 BF16
MACs per cycle) with implicit-im2col convolution, attention with online
softmax over key chunks (single query with progressive-precision keys, and
many queries with a causal mask), a 512 KiB SECDED
scratchpad, a four-channel AXI4 DMA with keep-list gather and scatter, a
descriptor-ring command processor, importance tables and a top-k selector
for cascade token and head pruning, and fault supervision with per-job
deadlines. It is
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
         |
         |   attention sequencer: expands ATTN into DMA, ARRAY and VEC
         |   sub-commands on the owned engines' issue ports
```

## Features that work in this release

`make test` runs the tests of every line; the test plan
(`doc/testplan.rst`) lists which test checks what.

- **Command processor**: two descriptor rings (slot-critical ring 0 taken at
  every job boundary), burst descriptor fetch, 16-entry queue with parity per
  32-bit word and injection, in-order issue per engine and out of order
  across engines through one shared offer register (one command per cycle
  across engines), 16 semaphores, implicit hazards (keep-list slots, the
  importance tables in both directions between ATTN and the SELECT-class
  commands, the function table, the ATTN reservation of the array, the
  vector unit and two DMA channels), fences, jobs with deadline, completion
  records after every older B response, abort with quiesce, ring halt and
  restart, descriptor faults; a **lockstep pair** (`CP_LOCKSTEP`, both
  configurations): a shadow copy runs the same inputs two cycles later and a
  comparator checks every output group of the two copies in every cycle
  (LOCKSTEP fault, fatal by default; self-test injection `LS_INJ`).
- **DMA**: four channels on one AXI4 manager, 3-D strided transfers with any
  alignment, halo padding, bursts split at 4 KiB and the burst limit, 16/8
  read/write IDs with out-of-order and interleaved data, read staging so that
  no beat of an errored burst is written, SLVERR/DECERR/time-out per
  descriptor; **gather and scatter** by the keep list of a slot (one
  keep-list reader shared by the four channels, row addresses by a
  shift-and-add stride accumulator, index checks before the row's bursts),
  the **gather/scatter window** (list entries FIRST to FIRST+NUM of a slot,
  ascending also against entry FIRST-1),
  **head-mask** plane skipping on every transfer.
- **Scratchpad**: XOR-folded banks of Hsiao (72,64) words, priority plus
  round-robin arbitration, read-modify-write with forwarding, correction,
  poisoning, scrubber, injection, zero sweep; fault events name the running
  job (or the no-job value).
- **Compute path, INT8**: implicit im2col for matmul (every A and B layout),
  convolution with any stride, dilation, kernel and batch, depthwise in
  grouped mode; zero points at the array edge; wrapping INT32; ping-pong
  drain; checksum compare per tile (the drained vector is registered before
  the checksum tree); **keep lists** (output rows = the slot's COUNT) and the
  **head masks** of a matmul (HM_N, HM_K); the **MATMUL mode word**:
  grouped columns (GROUPED, one column per head, pruned heads' groups
  skipped), nibble-plane A (the high plane weighed by 16, the low plane
  unsigned, so the two planes' sums add up to the INT8 sum), K-major grouped
  A (A_GKMAJOR) and grouped B strides (B_GSTRIDE) in the operand sequencer;
  in the vector unit the transposed tile store (C_TRANS, whole column words
  through a corner-turn buffer), the written-column mask of pruned heads,
  the INT32 partial add of ACC_C (partial reads ordered after every earlier
  tile's stores), FP_PATH, and the per-head sums of IMP_HEAD on the head
  importance stream to the importance tables (GROUPED: one head per column;
  without GROUPED, the PV of many-query attention: every column's sum to
  the one head IMP_HIDX).
- **Compute path, INT4 weights** (IN_FMT INT4): signed or unsigned 4-bit
  weights packed two output channels per byte with 4-bit zero points,
  INT8 activations, INT32 accumulation; every MATMUL layout, C_TRANS,
  FP_PATH, CONV, DWCONV, the keep list and both head masks; each PE forms
  two products per cycle from one activation into two accumulators (the
  BF16 odd bank registers), so the array does 1,024 MACs per cycle in the
  macrocell and 32 in the smallcell with the operand words per cycle of
  INT8; an INT4 tile of 2 x ARRAY_COLS channels drains to the vector unit
  as two ordinary tiles; the checksum covers INT4 tiles; DWCONV runs at the
  INT8 rate (one activation per row and cycle).
- **Compute path, BF16**: every ARRAY opcode and layout with two-byte
  elements; per PE pair one FP32 product former and FP32 adder (256 BF16
  MACs per cycle in the macrocell) at full rate (the B side runs one group
  ahead of A for 512-byte row strides, so the BF16 matmul's reads fall in
  different banks), even and odd partial sums combined in the drain, DAZ,
  flush to zero, round to nearest even, canonical NaN.
- **Compute path, FP8 inputs** (IN_FMT FP8 E4M3 and FP8 E5M2, A and B):
  one byte per element with the INT8 address formulas and reads (half the
  operand words of BF16), each element widened exactly to BF16 in the
  operand sequencer's emitter (subnormals to BF16 normals, E5M2 infinities
  kept, every NaN to the canonical NaN), then computed exactly as the BF16
  command on the widened operands at the BF16 rate; every ARRAY opcode and
  layout that BF16 runs, every OUT_FMT; the tiles reach the drain and the
  vector unit as BF16 tiles.
- **FP8 outputs** (OUT_F8, header word 1 bit 7, with OUT_FMT 0 E4M3 or 1
  E5M2): MATMUL, CONV and DWCONV from every IN_FMT and the VEC operations
  with an output stage (not REQUANT) store `fp8(v)` of the
  floating-point output path, rounded once from FP32 to nearest even with
  the formats' subnormals, saturating to the largest finite value (448,
  57344) for overflow and infinities, every NaN to 0x7F; one byte per
  element stored exactly as INT8 output (C_TRANS, TRANSPOSE, column
  masks, rates); the lane's one output conversion (`nh_vec_fpcvt`) rounds
  FP8 on its INT32 shifter, guard and sticky logic and rounding add; OUT_F8
  with OUT_FMT 2 or 3, on REQUANT, on the attention operations and on
  other opcodes is a descriptor error; the FP8-output tests
  (`test_fp8_out_matmul`, `_conv`, `_ctrans`, `_vec`, `_modes`,
  `_sweep`, `_drain_mix`, `_desc_errors`, `_abort_drain`) compare it with
  the model in the smallcell.
- **Vector unit**: INT8 lanes (bias, Q31 requantization, zero point,
  saturation, clip, INT8 and INT32 outputs); the floating-point output path
  (FP32 bias and scale; FP32, BF16, INT32, INT8 and FP8 outputs from INT8 and
  BF16 layers); one FP32 multiplier and one adder per lane, shared by the
  drain (add then multiply) and the VEC items (multiply then add) with the
  order hazard kept by the source select; a VECTOR token, and the first
  item of a VEC operation, enters within 16 cycles of its acceptance
  behind a streaming drain (a first item of the floating-point path behind
  a floating-point drain up to four cycles later); EXP, RECIP and RSQRT at one lane cycle per vector (the
  function unit's result to the clip directly); the
  function table RAM with FTAB_LOAD; the **VEC stream engine** (operand
  walks of A, B and the per-column records, poison stops, abort) with every
  VEC operation: **CVT, ADD, MUL, AFFINE, REQUANT, EXP, RECIP, RSQRT, SILU,
  GELU, RMAX, RSUM, SOFTMAX, LAYERNORM** in every format and with
  **TRANSPOSE** stores (whole words through the corner-turn buffer when
  the rows are whole vectors; SILU and GELU as multi-pass items through the
  lane and the function unit; SOFTMAX and LAYERNORM as three row passes
  under the row-pass controller, two sets of row scalars so that the next
  row's pass 1 runs beside the current row's passes 2 and 3, with the row
  scalars from the reduction unit and the function unit's row path); the
  **function
  evaluation unit** (exp, reciprocal, rsqrt from the loaded table at one
  vector per cycle, two regions held in a flop working set, a row path for
  one scalar per request) and the **row-reduction unit** (sums in the
  specified order of 4N partials, lane combination and pairwise tree with
  pipelined levels, two rows interleaved in two sets, one-vector rows
  straight into the tree; max through a comparator tree);
  the four **attention VEC operations** ATT_P1 (pass 1: running maximum and
  normalizer per row across chunks, with the low-plane rerun), ATT_FLAG
  (progressive-precision flags to the sequencer), ATT_P2 (probabilities as
  the PV operand) and ATT_IMP (token importance summed over heads, pair
  beats on the token importance stream, one +0 update per kept token when
  no row takes part); the MANY and CAUSAL fields of ATT_P1, ATT_P2 and
  ATT_IMP, and ATT_IMP's DELTA (per-position sums from and back to the
  delta buffer) and STREAM (the delta buffer's words as token updates).
- **SELECT engine**: importance tables (FP32 token and head scores in one
  RAM, not-pruned bits in flops) with IMP_CLEAR, IMP_STORE, IMP_LOAD and
  IMP_ADD through a pipelined FP32 read-modify-write with forwarding; the
  **top-k selector**: streaming quick-select with 8 (2) comparators per pass,
  above- and below-pivot FIFOs, equal scores counted, a bounded number of
  passes for every input, final index-order pass with prefix-sum compaction,
  exactly k kept with the lower index winning ties, warm-up, ascending keep
  list and head mask written to the slot; **probability-mass selection**
  (SELECT MASS: the smallest leading set holding P/65536 of the exact
  fixed-point score mass, at the resolution of a 64-bin histogram of the
  scores, capped at K): a maximum pass, a histogram pass at SEL_CMPS scores
  per cycle into per-lane histogram copies in the partition FIFO RAMs, two
  bin scans and a shift-and-add P*S, then the value-threshold final pass or
  the quick-select with k = K.
- **Registers and faults**: AXI4-Lite port on its own clock behind register
  slices, per-source status, mask, severity, counters, first-error capture
  (source, job, address), watchdogs on every engine, `fault_fatal`,
  performance counters, checksum fault injection (`CSUM_INJ`), the lockstep
  comparator's self-test (`LS_INJ`), C header and driver in `sw/`. Every AXI4 input and output of `m_axi_*` passes a
  register slice.
- **Attention with many queries** (MANY, prefill): per block of
  ARRAY_ROWS queries and kept head one QK^T MATMUL over all the block's
  keys (keys as rows, scores stored transposed), ATT_P1 and ATT_P2 per row
  group, one PV MATMUL over all keys, two slots so that the array and the
  vector unit work on different pairs; K and V of the kept tokens resident
  in the work area, K fetched first; any query count (a partial last
  block), keep lists (keys, and query rows as list positions), head masks,
  INT8 or BF16 output; the **causal mask** with a programmable position of
  the first query (Q_POS0), key chunks wholly after a block's last query
  neither fetched nor computed, masked positions inside the VEC operations
  (`nh_attn_many`, the MANY fields of ATT_P1 and ATT_P2); **progressive
  precision per row** (NIBBLE: FLAG per row group, the refetch queue of
  flagged rows one row at a time, low-plane fetch, recompute, pass 2 and a
  grouped PV of the row, while the other rows, blocks and heads go on) and
  **importance** (IMP_EN: ATT_IMP into the delta buffer per pair, one token
  stream per command, head sums of the PV through IMP_HEAD with IMP_HIDX)
  in the sequencer (`nh_attn_many_rfq`, `nh_attn_many_rw`), with the
  vector unit's ATT_IMP DELTA and STREAM and the non-grouped IMP_HEAD of
  the vector unit and the operand sequencer; run at the top level against
  the model in the smallcell (`test_attn_many_nibble_imp`,
  `test_attn_many_abort_nibble_imp`, `test_attn_many_refetch_slverr`,
  `test_attn_cascade_job`, `test_vec_att_delta`,
  `test_matmul_imp_head_one`). The sequencer's unit bench checks every MANY sub-command, with NIBBLE and
  IMP_EN, and its issue rules against its own expansion model
  (`attn/test_attn_seq_many_nibble_imp`, `attn/test_attn_seq_many_random`).
  **K and V streamed** (KV_STREAM, ATTN `w2` bit 12, `nh_attn_kvs`): the
  work area holds per-chunk K and V buffers of one head, a score and a P
  buffer of three chunks, the state, the records and an INT32 O partial,
  so its size depends on D only and any T' up to MAX_TOKENS runs; per pair
  (block, kept head), one pair after the other, K is read twice (pass 1
  with ATT_P1 per chunk, pass 2 with ATT_P2) and V once, chunks at or
  after the block's n_b never; QK^T per chunk, with CAUSAL the last two
  chunks in one VEC step when the last starts after the block's first
  query, and the PV per chunk as the grouped MATMUL (one group per query)
  with ACC_C; O equal to the resident form's. Dense keys, keep lists, head
  masks, CAUSAL, partial blocks, INT8 and BF16; NIBBLE and IMP_EN with
  KV_STREAM are not built (descriptor errors). Run against the model on the
  smallcell: `test_attn_many_stream_random` (T' up to MAX_TOKENS, K and V
  read bytes against the page's traffic formula), `test_attn_many_stream_both`
  (the same commands resident and streamed, equal O),
  `test_attn_many_stream_slverr`, `test_attn_many_stream_abort` and
  `test_attn_many_stream_desc_errors` pass; on the macrocell
  `test_attn_many_stream_macro` (400 kept tokens of 440, beyond the
  resident bound, 2 of 16 heads, CAUSAL with the merged last step) passes:
  22,330 cycles, K 86,144 and V 49,280 read bytes; and
  `test_attn_many_stream_macro_cols` (the same command with a block of 24
  queries: two column blocks of the grouped PV, two row groups of the
  passes) passes: 26,757 cycles, K 52,992 and V 13,248 read bytes.
- **Attention** (ATTN, single query): the sequencer `nh_attn` with
  descriptor checks, slot header and parameter reads, work area, column
  records, and the sub-command scheduler (double-buffered K and V chunks
  with K rows `EK + 8` bytes apart, QK^T in grouped mode, pass 1, flags,
  refetch queue of flagged heads that never holds the other heads, pass 2,
  PV with INT32 partials, token and head importance), abort and quiesce;
  keep lists and head masks; INT8 or BF16 output. Run at the top level
  against the model (`test_attn_*`) and alone by its unit bench
  (`dv/tests/unit/attn`, engine stubs, an independent expansion model of
  the sub-commands).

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
| command processor | lockstep pair | lockstep pair |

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
  sub-command extensions of the DMA, operand sequencer and vector unit).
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
make elab-nh_npu_smallcell  # the same for one configuration
make test      # the self-checking test suite; last line 'N passed, N failed'
make ci        # all three, one after the other
make formal    # SymbiYosys proofs of common cells (FIFOs, register files, arbiters, CDC, nh_cg_reg)
make test-coverage  # make test with the smallcell builds compiled for coverage, then the 90% check
make mutants-ci     # every mutant still applies; the 16 of CI_MUTANTS are each killed in this run
```

`make test` runs the top-level tests on the configurations each declares,
the unit benches (command processor, DMA, scratchpad, SELECT engine,
attention sequencer, protocol checkers) and the pytest suites of the model
and the C header. A module's independent measurements may run as parts in
simulator processes of their own (`PARTS`), and a module whose command is
one of another module's parts names them (`PARTS_OF`), so that the
command runs once for both: `test_attn_prefill_util` is the combine step
over the part `off` (the causal-off run) of `test_attn_prefill_target`,
whose parts are `off` and `causal` (test plan, "Running"). A
build that needs the memory lock can be made alone with
`python3 dv/run_tests.py ... --build-only` and its tests run later with
`--no-build`. Continuous integration (`.ci/run`) installs the pinned
packages and ccache and runs six checks: `make test-coverage` (the suite,
with the smallcell builds compiled for coverage, so that the suite runs
once and its smallcell tests give the coverage; it checks the suite's
`N passed, 0 failed` and `coverage (smallcell): PASS`, 90% of the lines
and branches of `rtl/`), with `make lint`, `make formal` and `make
mutants-ci` (16 of the 30 mutants in use, 8 control and 8 datapath,
`doc/mutants.rst`, "What continuous integration runs") and the smallcell
elaboration beside it; the macrocell elaboration (`make
elab-nh_npu_macrocell`, 238 s and a 15.0 GB peak alone, so never
beside the macrocell build or lint) starts beside the rest of the suite once lint,
formal and the mutants have ended and the suite prints `BUILDS done`, if
the machine then has `CI_ELAB_MEM_KB` (16,500,000 kB) available, and
otherwise after the other checks. It fails when a check fails, a tool is missing, a
check's verdict line is missing, or the run reaches 110 minutes (then the
checks still running are stopped; the aim is 60 minutes, and a run past
120 does not land). Not part of it: the macrocell half of coverage (`make
coverage` runs both configurations) and `make pnr`.

The smallcell coverage build took 1,672 s in an earlier rehearsal (about
130 s plain): gcc's value numbering walked the coverage counters' stores at
every load of the long evaluation functions. Coverage builds now limit that
walk (`--param=sccvn-max-alias-queries-per-access=20`) and compile one C++
file per compiler run: the smallcell top-level coverage build alone took
720 s of compiler CPU with 3 make jobs, as the plain build (706 s), against
1,498 s before (`doc/coverage.rst`, "Build time"). A coverage build
simulates about 1.6 times as slowly as a plain one. The mutant builds
compile through ccache with sources named relative to each copy's root, so
that a mutant compiles only the files its line changes (`doc/mutants.rst`,
"Compiler cache" and "Run time").

The macrocell top level is built with hierarchical Verilation:
`dv/env/nh_hier.vlt` makes the PE pair a hierarchical block, Verilated and
compiled once, whose library serves all 256 pair positions (`python3
dv/run_tests.py --flat` builds the macrocell as before; the smallcell, the
unit benches and every coverage build have no block). Verilator 5.052 uses a
parameterized block's library in the top model only when it is given a
parameter file (`dv/env/nh_hier_params.vlt`, which declares nothing).

CI rehearsal of this design: `.ci/run` on a clean clone of ff07400 (only
documents and the mutant table's named test for M08 follow it) with an
empty HOME on the 8-core machine with 23 GB, a smallcell build and a few
tests of the mutant M08 running beside it for about 15 minutes: 4,042 s,
past the 60 minutes the run must stay under (listed). `make
test-coverage`: 405 passed, 0 failed, 2 listed known failures
(`test_vec_rate` and `test_attn_prefill_util` on the macrocell); suite
3,986 s wall, 23,581 s CPU (builds 3,615 s, the macrocell top level 1,795
s of them); `coverage (smallcell): PASS`, 98.8% of the lines and 98.6% of
the branches of `rtl/`, 91 of 97 cover points hit, seven files under 90%
(`doc/coverage.rst`). The macrocell elaboration ran beside the end of the
suite (22.4 GB available). `make lint`, `make formal` and `make elab`
passed. `make mutants-ci` failed: 15 of its 16 mutants killed, M08 not
(its named test was `test_abort_drain`; see "Known issues"); with M08
named with `test_int4_abort_drain` (92d9e02), `make mutants-ci` on a clean
clone with an empty HOME: the 16 killed (M08 by `test_int4_abort_drain`,
`a_dr_row0`), 425 s, `mutants (ci): pass`.

`.ci/run` on a clean clone of a3518d4 (the same code with the shared job
loop of the test environment; only README text follows it), with an empty
HOME and nothing else running: every check passed in 2,856 s, under the
60 minutes and above the 30-minute aim. `make test-coverage`: 405 passed,
0 failed, the same 2 listed known failures, the same target figures;
suite 2,814 s wall, 18,978 s CPU (builds 3,141 s, the macrocell top level
1,329 s); `coverage (smallcell): PASS` with the figures above. `make
mutants-ci`: the 16 killed in 686 s. `make lint`, `make formal` and `make
elab` passed (the macrocell elaboration beside the end of the suite).

The elaboration (`lint/elab.tcl`) checks the PE pair once, as a module of
its own with the parameters of its instances, and each configuration with
every pair instance as a box (its ports only): the flat macrocell netlist
is mostly the 256 pairs (2,479,592 of its cells are the MAC array's, 9,637
per pair), and Yosys's latch pass grows faster than linearly with the size
of one module (the flat MAC array alone had passed 17 GB and 25 minutes in
it when it was stopped, on a loaded machine). The pair's run fails on any
combinational path from one of its inputs to one of its outputs, so no
loop of the whole design can pass through a pair; nets between the pairs
and the rest are checked in the configuration's run (box inputs count as
used, box outputs as drivers), and every pair instance must have the
parameters of the pair's run. On the smallcell it takes 43 s of CPU and
0.94 GB (48 s and 1.09 GB flat), and each of five planted faults in copies
of the RTL fails it: a latch in the pair, an input-to-output path through
the pair, a pair input without a driver, a second driver on a pair output
net and a loop in the array's logic. The macrocell run with the pairs as
boxes was not completed: twice under the shared memory lock, with other
work using about 11 GB of the machine, it was stopped inside `read_slang`
(slang's own elaboration; `slang` alone on the macrocell used about 11
GB), once by its 25-minute guard at 11.3 GB after 74 s of CPU (the page
cache thrashing) and once at 13.9 GB after 85 s of CPU, to keep the
machine from running out of memory. Run alone on this design it passed in
238 s with a 15.0 GB peak (585 s and 20.4 GB flat); so CI still needs a
machine of at least 24 GB, and the macrocell elaboration must not meet the macrocell
build (its compilers) or lint. A macrocell simulation holds only 0.13 to
0.14 GB (the prefill target's parts) and the hierarchical macrocell
Verilation 1.4 GB (1,821 s of CPU for the whole build, 540 s of it the
top model's Verilation, on the loaded machine), so once the builds are
done the elaboration fits beside the remaining simulations.

Outside continuous integration:

```
make coverage      # the suite with line, branch and cover-point coverage, both configurations
make mutants       # the whole planted-fault table (deliberate test bugs, applied to copies)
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
`make test` runs them and fails when a target is missed (a target listed
as a known failure is counted apart). Targets are the specification's.
Every simulation figure below was measured by the CI rehearsal of ff07400
(see "Build and test").

| what (macrocell) | target | measured | test |
|---|---|---|---|
| INT8 256x256x256 matmul, operands resident, issue to completion | at most 38,000 cycles | 32,904 cycles (no empty k-step) | `test_matmul_target` |
| BF16 256x256x256 matmul, same measure | reported beside INT8 (limit 76,000, the INT8 target times the MAC ratio) | 67,743 cycles (ideal 65,536; 2,040 empty k-step cycles in 255 gaps of 8, the two bank-conflicting groups of each tile) | `test_bf16_matmul_target` |
| FP8 (E4M3 and E5M2) 256x256x256 matmul, same measure | at most 76,000 cycles (the BF16 bound; 65,536 ideal) | 65,695 cycles for each format (no empty k-step) | `test_fp8_matmul_rate` |
| INT4-weight 256x256x256 matmul, operands resident, issue to completion | at most 19,000 cycles (16,384 ideal) | 16,536 cycles (no empty k-step) | `test_int4_matmul_target` |
| 3-D DMA read, 68 KiB in 256-byte rows, unaligned, latency 100: R beats / cycles | at least 90% | 96.0% (2,448 beats in 2,550 cycles) | `test_dma_target` |
| gather of 1,024 of 2,048 rows of 1 KiB, latency 100: R beats / cycles | at least 90% | 99.2% (32,768 beats in 33,030 cycles) | `test_gather_target` |
| top-512 of 4,096 random FP32 scores, SELECT issue to completion, mean of 16 sets | at most 2,000 cycles | 1,607 cycles (16 sets: 1,188 to 2,032; worst of six adversarial sets 1,526) | `test_select_target` |
| watchdog expiry to `irq_fault` | at most 16 cycles | 5 cycles | `test_watchdog_target` |
| command issue rate across engines (command processor bench) | 1 per cycle | 12 commands in 12 cycles | `cmdproc/test_cp_issue_rate` |
| pruned single-query attention (2,048 tokens, 16 heads, D 64, latency 100): keep list of 1,024 against dense | at most 52% bytes, 60% cycles | 50.0% of the read bytes (2,162,688 of 4,325,376) in 51.1% of the cycles (113,509 of 222,015; each run a process of its own); dense read-bus occupancy 60.9% | `test_attn_target` |
| prefill attention (MANY, 64 queries, 256 tokens, 4 heads, D 64, latency 100): MAC utilization with CAUSAL clear; causal command (Q_POS0 64) against it | at least 50%; at most 60% of the cycles | 34.2% (47,967 cycles for 8,388,608 MACs): missed; causal at Q_POS0 64 51.2% of it (24,559 cycles): met (both in the CI rehearsal of ff07400) | `test_attn_prefill_util`; `test_attn_prefill_target` |

Synthesis (Yosys and OpenSTA, ASAP7 slow corner, 2,500 ps, before
placement; commands and per-module tables in `doc/synthesis.rst`):

| what | measured | make target |
|---|---|---|
| command processor alone (the pair's main copy), with the smallcell's parameters (SELECT and ATTN present, `ENG_PRESENT` 9'h1FF) | 37,843 cells, 7,350 um2, slack +417.0 ps (in2reg) with OUT_F8's header check, the same figures as the design before it in the same series of runs; 37,843 cells, 7,350 um2, slack +417.0 ps (in2reg) on this release's design (38,729 cells, +453.9 ps in the earlier release figure) | `make syn-block-cmdproc` |
| lockstep comparator of the command processor pair (smallcell: shadow input delay lines, main output delay lines, compare, event, self-test); the pair | 8,744 cells, 1,510 um2, slack +983.6 ps (in2reg; the compare reg2reg +1,884.5 ps); one copy (`make syn-block-cmdproc`, the main copy, on this design) 37,974 cells, 7,360 um2, +359.8 ps; the pair about 84,700 cells and 16,230 um2 (two copies plus the comparator, not synthesized as one block) | `make syn-block-cp_lscmp`, `-cmdproc` |
| register unit alone (AXI4-Lite slave, bridge, register file with LS_INJ, fault manager with 8 fault ports); fault manager alone | 19,379 cells, 2,700 um2, +1,090.0 ps on this release's design (18,714 cells, +1,058.5 ps with 7 fault ports; the bridge's crossing paths checked against one destination period); 12,348 cells, +1,014.7 ps with 7 fault ports (not run again) | `make syn-block-regs`, `-fault_mgr` |
| DMA alone (smallcell), shared keep-list reader, window, split into control and data sides, event of a descriptor dropped by an abort | 70,202 cells flattened (69,570 without the dropped descriptor's event, 69,773 before the split, 76,135 with hierarchy; 123,210 before the second area attempt), timing met (reg2reg 469.6 ps; the 0.0 ps summary is a latch borrow) | `make syn-block-dma` |
| operand sequencer alone (smallcell), with INT4 weights (two tile entries per INT4 tile, 4-bit zero points, nibble selection) and the split into `nh_opseq_datapath` | 38,267 cells, 6,010 um2, slack +77.8 ps on this design (FP8 outputs, the command intake's split into `nh_opseq_intake` and the skew's delay lines; 38,499 cells, +94.2 ps in the earlier figure of this release) | `make syn-block-opseq` |
| SELECT engine (smallcell): whole, importance tables (after their split), selector, the selector's probability-mass histogram | 38,846 cells, +219.7 ps with the probability-mass select (34,970 cells, +211.5 ps before it); 16,828 cells, +158.8 ps (not run again); 19,613 cells, +185.8 ps (16,117 cells, +142.1 ps before); 3,934 cells, +1,137.1 ps (10% port delays) | `make syn-block-select`, `-imptab`, `-topk`, `-topk_hist` |
| PE pair with BF16 and INT4 weights (a 9x5 multiplier and a second 32-bit adder per PE); 4x4 array with both | 5,942 cells, 644.0 ps (4,902 cells, 563.2 ps before INT4; the same again in this release's area attempt, whose two forms gave 6,008 and 6,096 cells and are not in the design); 46,715 cells, 493.4 ps (37,738 cells, 531.4 ps before INT4: above the 40,000 of the layout rule) | `make syn-block-pe_pair`, `-array_small` |
| MAC array with its drain control, the macrocell's parameters (32x16, 32 lanes), hierarchy kept as `make synth` keeps it | 1,948,094 cells, 246,000 um2; reg2reg +723.1 ps, gated clock +699.0 ps (the 0.0 ps worst is an in2reg latch borrow) with the drain shift and bank copies as flops of their own (1,948,027 cells, -893.7 ps and -34.0 ps before, from the merged bank-select flop's 2,097 loads) | `make syn-block-array_macro SYN_PATHS=10` |
| vector lane with one FP32 multiplier and adder shared by the drain and the VEC items; function-table load engine | 18,419 cells, 634.0 ps with the FP8 output conversion (reg2reg 856.6 ps through the conversion's shift select; 18,591 cells, 678.6 ps, reg2reg 910.6 ps before it in the same series of runs); 18,591 cells, 678.6 ps (23,633 cells, 820.5 ps with the VEC items' own multiplier and adder; 16,795 without the VEC path, 8,667 INT8 only); 560 cells, 1,812.1 ps | `make syn-block-vec_lane`, `-vec_ftab` |
| VEC stream engine (smallcell: walks, formers, conversions, row-reduction unit, row-pass controller of SOFTMAX and LAYERNORM, the VECTOR window's first-item reads) | 73,401 cells, 9,450 um2, +685.7 ps on this design (the FP8 output format, LAYERNORM's AM entries, B's conversion shared with the attention lanes, the split into `nh_vec_eng_kfld` and `nh_vec_eng_rred`; 74,403 cells, 704.2 ps in the earlier figure of this release) | `make syn-block-vec_eng` |
| function evaluation unit, 4 lanes (gated working set and stage registers through `nh_cg_reg`); row-reduction unit, 4 lanes (32 lanes flat; 32 lanes with the hierarchy kept, as the macrocell maps it) | 68,783 cells, 10,700 um2, 673.1 ps with the abort input (68,256 cells, 569.1 ps before; 92,819 cells and 863.3 ps before the earlier area change; its 32-lane figure, 582,408 cells, is of the design before it; measured on the first form of the abort input, which also cleared the row path); 28,253 cells, 813.4 ps with the pipelined tree levels, two interleaved rows and one-vector rows (23,929 cells, 913.3 ps before them, with the smallcell's `TAG_W` 1; the earlier 4-lane figures were of `TAG_W` 8; the 32-lane figures that follow are of the unit before the pipelined tree) (186,556 cells, 804.6 ps; 204,932 cells, 466.1 ps, which was -398.0 ps before the operand selects became registers) | `make syn-block-vec_fnu`, `-vec_red` (`SYN_PARAMS_vec_red="LANES=32 TAG_W=8"`, `FLATTEN=0`) |
| attention sequencer alone (smallcell); the attention VEC operations (smallcell lanes) | 37,358 cells, 5,040 um2, slack +289.4 ps on this design with MANY's KV_STREAM form (31,278 cells, +252.8 ps before it); 115,132 cells, 16,600 um2, +223.3 ps on this design with ATT_P1's three lane cycles (its buffers and chains of `l` updates), the shared input conversion and the readers without row groups (107,516 cells, +1,065.9 ps in the earlier figure of this release) | `make syn-block-attn`, `-vec_att` |
| whole vector unit with the smallcell's parameters (`MAX_HEADS` 4, `MAX_TOKENS` 256), hierarchy kept (the flat run did not finish in 56 minutes) | 426,237 cells, 58,100 um2; MET +148.2 ps (reg2reg in the reduction unit; in2reg +278.3 ps) with `abort_req` registered at the unit's boundary, the shared input conversion, the readers without row groups and the store's shared beat select (441,354 cells, -683.2 ps in2reg from `abort_req` before, same series of runs); not run again with ATT_P1's three lane cycles (about 16,000 cells more in `make syn-block-vec_att`), the FP8 outputs and the splits | `FLATTEN=0 make syn-block-vector` |
| register unit placed and routed with the minimum port delays (`make pnr-regs`, design of 01c5e6f, seven fault ports) | sign-off PASS: WC setup +716.7 / hold +27.3 ps, BC setup +1,098.0 / hold +10.5 ps; 19,187 nets routed, no detailed-route violation; 18,411 cells from the flow's synthesis, 257 hold buffers | `make pnr-regs` |
| accumulator placed and routed with the minimum port delays (`make pnr-accum`) | sign-off PASS: WC setup +804.6 / hold +22.0 ps, BC setup +1,134.4 / hold +7.8 ps; 12,734 nets routed, no detailed-route violation; 12,592 cells from the flow's synthesis, no hold buffer | `make pnr-accum` |
| lockstep comparator placed and routed with the minimum port delays (`make pnr-cp_lscmp`) | sign-off PASS: WC setup +810.4 / hold +15.0 ps, BC setup +1,165.8 / hold +0.8 ps; 13,103 nets routed, no detailed-route violation; 9,111 cells from the flow's synthesis, no hold buffer | `make pnr-cp_lscmp` |
| whole smallcell (this release, commit 157a8ba) | 958,065 cells (144,215 flops, 676 clock-gate latches), 30 SRAM macros (the eight RAMs, tiled), 145,000 um2; `clk` met (the summary's 0.0 ps is the borrow of late clock-gate enables into their latch, gating checks 729.8 ps; flop endpoints +140.7 ps, from the attention VEC operations' opcode register into an operand reader's row register), `clk_reg` 5,796.5 ps; the target's timing step needs the constraints' hierarchy fix of 0931b02 (853,797 cells and +340.7 ps on flop endpoints on an earlier design; 688,156 cells before the attention VEC operations and the function evaluation unit's area change) | `make synth SYNTH_TOP=nh_npu_smallcell` |
| gate-level simulation of that netlist (commit 157a8ba) | `make gls-reset`: PASS (13 control outputs known at every sample through reset and 2,048 core cycles after it; the `+no_reset` self-test fails as it must); `make gls-test GLS_INIT=x`: PASS (3 read and 3 write bursts, no unknown sample in 3,079 core cycles); `make gls-test` from random state: not run | `make gls-reset`, `make gls-test` |
| whole macrocell (commit 157a8ba, this release before its FP8, probability-mass, attention-split and vector changes) | 5,797,652 cells (547,943 flops, 6,986 clock-gate latches), 168 SRAM macros, 990,000 um2; `clk` VIOLATED: -878.5 ps (from the accumulator's drain bank register, 2,097 loads unbuffered before placement, through the drain select into `vin_data_reg`), gated-clock checks -34.0 ps, `clk_reg` +5,796.5 ps | `make synth` |
| whole macrocell (commit 14b241d: before the attention VEC operations, the function evaluation unit's area change, the VECTOR window's first-item logic and the K buffer stride) | 4,203,632 cells (400,803 flops), 168 SRAM macros, 792,156 um2; `clk` met: +179.9 ps on flop endpoints (from `abort_req` into the operand sequencer's A-side group FIFO), latch borrow as above, gating checks 404.3 ps; `clk_reg` 5,753.0 ps (4,052,669 cells and -181.7 ps before the row-reduction unit's registered operand selects) | `make synth` |


## Known issues

Each line is a failing test, a missed or unmeasured target, a feature not
built or a known weakness. Failing tests are listed with their reasons in
`dv/known_failures.txt` too; `make test` runs them and counts them apart.

Features not built (their opcodes, issue classes, registers and fault codes
are reserved):
- MANY without KV_STREAM keeps K and V of every kept token resident in
  the work area, so its kept tokens are bounded by the scratchpad (about
  880 tokens of 4 heads of dimension 64 in the macrocell); with KV_STREAM
  the bound is MAX_TOKENS, but NIBBLE and IMP_EN are not built in that form
  (descriptor errors): the head importance of MANY needs the PV with rows =
  queries plus the INT32 partial of earlier chunks, and the MATMUL adds a
  partial (ACC_C) only in the grouped form.
- MANY with KV_STREAM is slower than the resident form of the same command:
  its PV runs in the grouped mode (one column per k-step, ARRAY_ROWS MACs
  per cycle), QK^T runs twice, and pairs run one after the other (a pair's
  fetches start when the previous pair has completed). Smallcell, 4 heads
  of dimension 16, 32 tokens, 8 queries, latency 100 (a scratch run of the
  top-level environment outside the suite, O checked against the model in
  both forms): 7,564 cycles resident, 25,282 streamed (4,096 and 12,288 K
  and V read bytes); CAUSAL at Q_POS0 8: 4,320 and 14,483. The macrocell
  command of `test_attn_prefill_util` streamed took 215,165 cycles against
  49,720 resident (557,056 read bytes), on a design whose streamed PV read
  a wrong B address (since corrected), so that figure is not of a working
  command and was not taken again; from the grouped
  PV's rate alone (`QB*n_b*D/ARRAY_ROWS` = 16,384 array cycles per pair, 8
  pairs) it takes at least about 131,000.
  An ACC_C on the plain MATMUL (operand sequencer and vector unit) would
  give the PV the plain rate and the head sums of IMP_EN.
- 2:4 sparsity and page-level key preselection (next release): codes
  reserved only.
- The vector unit's rework is built in part: the lane's one FP32
  multiplier and adder shared by the drain and the VEC items with the order
  hazard, the lane's AM order for VEC items (LAYERNORM passes 2 and 3
  entered as pass codes 5 and 1: one and two lane cycles), the results of
  EXP, RECIP and RSQRT to the clip directly, the reduction tree's pipelined
  levels,
  the two sets of row scalars of SOFTMAX and LAYERNORM and the transposed
  VEC store of whole words (rows that are whole vectors; INT8 A or B in the
  smallcell, SILU, GELU and the row reductions and operations still store
  one element per word), and the attention VEC operations as control
  words through the lanes' multiplier and adder and the function unit's
  loop (ATT_P1 3 lane cycles per vector, a chunk's scores waiting for its
  maximum in a FIFO before their second entry; ATT_P2 4, ATT_IMP 3), with
  ATT_P1's chunk maximum and sum on the row-reduction unit and its row
  scalars on the row-pass controller's multiplier and adder
  (the update of `l` on three chains of rows, 7 cycles a chunk each;
  `nh_vec_att_dp` and the attention row unit's own FP32 units are
  removed). Not built: the table evaluation in the lane ("Planned:
  structure of the function evaluation unit"), and every operation at its
  rate (`test_vec_rate`, a listed known failure).
- The MATMUL K-range head mask (HM_K) is built; the suite runs it on INT8
  and INT4-weight row-major operands only (`test_matmul_keep`,
  `test_int4_modes`).

Failing tests (also in `dv/known_failures.txt`, which gives the same
reasons; `make test` runs them and counts them apart):
- `test_attn_prefill_util` (macrocell): MAC utilization with CAUSAL clear
  below the 0.5 of the target: 0.342 (47,967 cycles) in the CI rehearsal
  of ff07400 (see "Prefill attention" below).
- `test_vec_rate` (macrocell): cycles from issue to completion above the
  specification's bound for EXP, RECIP, RSQRT, SILU, GELU, SOFTMAX,
  LAYERNORM and ATT_P1; in the CI rehearsal of ff07400: EXP 333 cycles
  (bound 304), RECIP 519 (432), RSQRT 587 (432), SILU 597 (323), GELU 927
  (380), SOFTMAX 1,729 (501), LAYERNORM 1,626 (1,013), ATT_P1 823 (671);
  CVT, ADD, MUL, AFFINE, the transposed CVT, ATT_P2 and ATT_IMP within
  their bounds (causes in `dv/known_failures.txt` and the vector unit
  page). The test's bounds for SOFTMAX, SILU and GELU may count fewer lane
  cycles than the vector unit page's own rates (SOFTMAX 1 + 2 + 3 = 6 by
  the page); the bounds were not reviewed against the page and are
  unchanged.

Targets, sign-off and flow:
- Release 1.0 sign-off is not complete, and no commit is named as the
  release: `make synth` of the macrocell on commit 157a8ba (before this
  release's FP8, probability-mass, attention-split and vector changes)
  misses the 2,500 ps: 5,797,652 cells (547,943 flops, 6,986 clock-gate
  latches), 168 SRAM macros, 990,000 um2; `clk` -878.5 ps (total
  negative slack -9,576 ns), from the accumulator's drain bank register
  `arr_dr_bank[0]` (one flop driving 2,097 loads, 2,350 ps on that net
  alone before placement buffers it) through the array's drain select into
  the accumulator's `vin_data_reg`; the gated-clock checks -34.0 ps (the
  accumulator banks' clock-gate enables in the MAC array, borrowing the
  whole half period into their latch); `clk_reg` +5,796.5 ps. Fixed in
  the RTL since, not measured on the whole macrocell: the drain control's
  per-column copies of the drain shift and bank select are flops of their
  own (`nh_dup_reg`, not merged by synthesis), and the block of the
  macrocell's array with its drain control (`make syn-block-array_macro
  SYN_PATHS=10`, hierarchy kept) goes from -893.7 ps (reg2reg, the same
  2,097-load net) and -34.0 ps (gated clock) to +723.1 ps and +699.0 ps,
  total negative slack from -6,833 ns to 0 (synthesis page, "Drain select
  of the macrocell array"). Its timing step first failed on the constraints'
  reference-leaf search in a netlist with hierarchy (fixed in
  `syn/nh_npu.sdc`, then run by the target's commands on the same
  netlist, 18.7 GB of memory); the smallcell's (commit 157a8ba, before this release's FP8,
  probability-mass, attention-split and vector changes) meets timing, with the constraints' fix of 0931b02 for
  the target's timing step; `make pnr`
  with the units' smallcell parameters and the minimum port delays: the
  register unit passes its sign-off (`make pnr-regs`, with the fault
  manager inside; on the design of 01c5e6f, before the lockstep
  comparator's fault port and LS_INJ), the port delays taken from the
  clock arrival at a leaf of the unit's own tree (`syn/nh_npu.sdc`), and
  so do the accumulator and the lockstep comparator (`make pnr-accum`,
  `make pnr-cp_lscmp`); the command processor's layout (`make
  pnr-cmdproc`, commit 157a8ba) did not reach its sign-off check
  (global routing reached with WC setup +85.2 ps and BC hold +2.0 ps on
  estimated parasitics; detailed routing was stopped in its first
  iteration, at 80% with 8,750 violations open and 17.8 GB resident,
  after 3 h 23 min, to free memory for other runs; 41,130 cells in the
  flow's synthesis, above the 40,000 of the layout rule); the attention
  sequencer's layout (`make pnr-attn`, on commit 384595c, before this
  round's streamed MANY form) did not reach its sign-off check either:
  31,383 instances placed, clock tree built and global routing done with
  WC setup +11.4 ps and no negative slack on estimated parasitics, but its
  detailed routing was stopped twice by the machine's out-of-memory
  handler at about 10.9 GB (beside other builds, in the first iteration,
  at 80% with 5,143 violations open); the other units (DMA, scratchpad,
  operand sequencer, MAC array, vector unit, SELECT engine) were not laid
  out;
  gate-level simulation from random state (`make gls-test`), the macrocell half
  of coverage and a new draw of the 30 mutants on the release design were
  not run; continuous integration runs 16 of the 30 mutants (with all 30
  its rehearsal took 3,759 s, past the 60 minutes; with the 16, 3,210 s;
  see "Build and test");
  `nh_npu_top` (about 1,300 lines of logic) is not split. Formal: the
  command queue's injection and empty-read properties are proved (`dv/formal/nh_cp_queue.sby`), its data
  and parity read-back is checked in simulation only (`nh_cp_queue_chk`;
  its induction did not finish); the DMA's burst ID pools and the top-k
  selector's FIFOs are not proved (they are checked in simulation by
  `nh_axi4_chk` and the selector's checkers).
- Probability-mass SELECT: the bins and masses are relative to the largest
  score, so a maximum pass over the table precedes the histogram pass; a
  mass select of 4,096 scores in the macrocell spends about 1,150 cycles
  before its keep decision (`test_select_mass_cycles` on this design:
  average 1,726 cycles when n* <= K, 2,633 when n* > K and the top-k search
  follows, above the 2,000 of the top-k target, which does not apply to
  it). The macrocell's partition FIFOs are built of four
  64-bit RAM slices per side (eight RAM instances of the same bits instead
  of two); the macrocell was not synthesized with them.
- Prefill attention: MAC utilization with CAUSAL clear below the 50% of
  the target (`test_attn_prefill_util`, a listed known failure): 34.2%
  (47,967 cycles) in the CI rehearsal of ff07400; the causal command meets
  its 60% there (`test_attn_prefill_target`: 24,559 cycles at Q_POS0 64,
  51.2% of it; 15,083 at Q_POS0 0). The vector unit bounds it: its passes
  run without a gap for most of the command, and below it QK^T runs at
  about a third of the array's peak (16 tiles of 64 k-steps); the
  attention page, "Many queries (prefill)", has the phases, taken on an
  earlier design of this release outside the suite. A split slot rule in
  the sequencer was built and taken out (no gain with the vector unit busy
  throughout).
- Attention decode: the dense single-query run of the target keeps the AXI
  read data bus 60.9% busy over the command (222,015 cycles for 135,168 R
  beats), below the 80% the specification asks of it (a "should"): the
  command's phases (pass 1 over K, then pass 2 and PV over V) are not
  overlapped beyond the V prefetch, P2 runs over the whole row before the
  first PV, each PV waits for the previous one's completion, and the QK^T
  chunks still meet about 2% bank conflicts (the smallcell breakdown by
  phase is in the attention page, "Targets"). One attempt (P2 per chunk,
  PV chunks back to back, a second keep-list reader in the DMA) was built
  and kept out of this release: it broke the sequencer's unit bench,
  `test_attn_abort` and `test_gather_abort`, and a reduced macrocell run of
  the same shape kept the bus only 60.1% busy with it (each 1,024-beat
  chunk arrived at about half a beat per cycle per channel). The pruned
  run's figures meet the targets (table above).
- Macrocell synthesis (`make synth`) was run on the design before this
  release's last units (commit 14b241d: 4,203,632 cells, setup met, `clk`
  +179.9 ps on flop endpoints; `doc/synthesis.rst`). Not synthesized as
  whole configurations: the attention VEC operations (about 155,600 cells
  for the smallcell's four lanes, so several hundred thousand more in the
  macrocell), the function evaluation unit's area change, the VECTOR
  window's first-item logic, the K buffer stride and the module splits.
  The whole vector unit as a block with its smallcell parameters
  (`FLATTEN=0 make syn-block-vector`, hierarchy kept, 40% port delay)
  meets 2,500 ps after the boundary register of `abort_req`: 426,237
  cells, worst slack +148.2 ps (register to register, from the stream
  engine's `k_lnorm` into a reduction lane's adder; in to register +278.3
  ps from `dr_data`); before it, on this release's design in the same
  series of runs, 441,354 cells and -683.2 ps, in to register from
  `abort_req` (an input at 40% of the period) through the attention walk,
  an operand reader and the store's take into the attention row counter
  (earlier: 443,666 cells and -731.0 ps before the split of `nh_vec_att`,
  536,998 cells and -518.6 ps before the attention operations moved onto
  the lanes). The flattened run of the whole unit has no figure (it did
  not finish in 56 minutes earlier and was not run again). These whole-unit
  figures are of the design before ATT_P1's three lane cycles, the FP8
  outputs and the last splits, which were synthesized as blocks only.
- Vector unit rework (area and rate): built as far as "Features not
  built" says; the whole unit's figure with its smallcell parameters is the
  one above (the shared lane multiplier and adder saved 24,883 cells, the
  row overlap, pipelined tree and whole-word transposed store added about
  17,000, DELTA and STREAM about 8,000, the attention operations on the
  lanes saved 93,332); `test_vec_rate` (a listed known failure) gives the
  rates against one vector per cycle. The attention operations' lane
  interface (`nh_vec_att_lane`) converts its INT32 scores on the stream
  engine's conversion of B (idle while an attention VEC is loaded; it had
  a conversion of its own before), and ATT_P1's `max(m, cm)` is a compare
  there, not on the row-pass controller as the vector unit page describes
  it.
- MAC array with INT4 weights: `make syn-block-array_small` 46,715 cells,
  above the 40,000 of the layout rule (37,738 before INT4): the 9x5
  multiplier and the second 32-bit adder of each PE. One attempt at
  sharing between the pair's INT8, INT4 and BF16 paths, in two forms, made
  the pair larger (`make syn-block-pe_pair`: 6,008 and 6,096 cells against
  5,942: shared bank reads; the FP32 significand add on a PE's INT4 adder)
  and is not in the design (synthesis page, "INT4 weights at double
  rate"); the rule is not met by sharing within the pair.
- Area of the smallcell units that `make pnr` lays out (aim 40,000 cells):
  the command processor (37,843 cells alone with SELECT and ATTN present,
  `ENG_PRESENT` 9'h1FF), the register unit (19,379), the MAC array with BF16
  (37,738), the operand sequencer (37,847) and the attention sequencer
  (37,358 with MANY's KV_STREAM form, 31,278 before it with MANY, NIBBLE
  and IMP_EN after its split into modules and the sharing between its two
  schedulers, `make syn-block-attn`; 42,385 before the split)
  meet it; the DMA does not after two
  attempts (70,202 cells flattened after the split into control and data
  sides; 123,210 before the first attempt); the vector unit does not
  (426,237 cells with its smallcell parameters and the hierarchy kept,
  `FLATTEN=0 make syn-block-vector`, on the design before ATT_P1's three
  lane cycles; 441,354 before the changes below): the attention operations
  are 115,132 cells on this design (`make syn-block-vec_att`; 98,126 after
  the shared input conversion and the readers without row groups, then
  about 16,000 more for ATT_P1's second-entry buffer and chains of `l`
  updates; their lane interface 26,058, `make syn-block-vec_att_lane`),
  the stream engine 73,401 (`make syn-block-vec_eng`), the function
  evaluation unit 68,256
  after its area change (92,819 before: working-set words and stage
  registers as gated `nh_cg_reg`, one 128-word select per lane), the
  row-reduction unit 23,929 (`TAG_W` 1, as in the smallcell). What is left
  is mostly arithmetic and storage the specification fixes (the per-lane
  128-word selects and FP32 units of the function evaluation unit, the
  lanes' integer and FP32 paths, the attention operations' own readers
  beside the stream engine's, the multi-pass sequencer's operand FIFOs in
  flops); the synthesis page, "Vector unit: abort boundary register and
  shared reads", has the per-module breakdown. Layouts: see the sign-off
  item above (a 60,000-cell layout needs about 18 GB, more than the
  machine had free beside the builds).
- Code coverage of this release is measured on the smallcell only, in
  continuous integration (98.8% of the lines, 98.6% of the branches, 91 of
  97 cover points in the rehearsal of ff07400; seven files under 90%:
  `nh_cp_lockstep` and `nh_secded_enc` with no line hit in their
  coverage-counted parts, `nh_attn_many_gw`, `nh_opseq_pace`,
  `nh_opseq_klhdr`, `nh_mul_csa`, `nh_dup_reg`); the macrocell half
  was not run.
  Gate-level simulation of the smallcell netlist (157a8ba, and 14b241d
  before it): `make gls-reset` and `make gls-test GLS_INIT=x` pass; the random-start
  `make gls-test` was not run (its build grows with the square of the flop
  count). `make formal` proves the register-file cells and the equivalence
  of `nh_cg_reg`'s two views besides the earlier cells.
- Mutation testing: every one of the 30 mutants in use ran on this
  release's design (`run_mutants.py run`, two at a time): 29 are killed
  and M12 (a lint sink of the MAC array that drives nothing) is proved
  equivalent by eqy; none is waived, and `run_mutants.py summary` passes.
  M04, M10 and M11, time-outs of an earlier run (the runner's limit under
  load, the script's limit during the build), are killed with the present
  limits. M23 was re-targeted to its renamed line, and M02 is killed by a
  DMA bench test (`dma/test_mut_dma_retire`). M12's proof makes the PE
  pairs black boxes (the mutant changes no file of them); the proof of the
  whole flattened array no longer ends within the script's limit. All 21
  named tests pass on the unmutated design (`run_mutants.py baseline`).
  All 30 ran again in one run in the CI rehearsal of 6ff7c99 (`make
  mutants-ci` with every mutant, 2,400 s beside the suite): 29 killed, M12
  equivalent. Continuous integration now runs 16 of them (8 control, 8
  datapath); the comparator of the lockstep pair and the other lines of
  this release are not in the draw (the mutants were not drawn again on
  this release's design). `doc/mutants.rst` has the table.
- Suite time: `make test-coverage` took 3,986 s wall (23,581 s CPU, builds
  3,615 s, the macrocell top level 1,795 s of them) with 8 jobs in the CI
  rehearsal of ff07400, and the whole CI run 4,042 s (see "Build and
  test"; 3,478 s in the earlier rehearsal of this release, before this
  round's tests of the FP8 outputs and the streamed MANY form), far above
  the ten-minute aim and the half hour that the requirements aim at for CI
  once every unit runs at the top level, and past the 60 minutes the run
  must stay under on that machine with another build beside it; on the
  idle machine the rehearsal of a3518d4 took 2,856 s (suite 2,814 s wall,
  18,978 s CPU), under the 60 minutes. The longest path
  is the macrocell build followed by the dense
  part of `test_attn_target` (in the rehearsal of ff07400 a 1,795 s build
  and a 1,580 s dense part, 3,375 of the suite's 3,986 s; its pruned part,
  897 s, and the six
  parts of `test_select_target` run beside it, `dv/env/nh_parts.py`). On
  the smallcell the Python side (cocotb's scheduler, the cocotbext-axi
  channels and their stall generators, the agents and monitors) takes about
  a third of a test's CPU time (perf by shared object on three smallcell
  tests: `libpython` 31 to 33%, the model 60 to 62%; cProfile of
  `test_dma_random`: about 11 task resumptions per simulated cycle, more
  than half of them the channels' stall generators); on the macrocell the
  model takes 85 to 90% (perf by shared object: `test_attn_target[dense]`
  90% the model and 5.5% `libpython`, `test_array_contention` 85% and 10%;
  a cProfile of the latter put half of its Python time in the array
  monitor, then reading every signal in every cycle). About a fifth of
  the macrocell model's time is spent in the calls into the PE pair's
  hierarchical block (per instance and evaluation: the DPI wrappers'
  conversions, the block's own evaluation loop and message-queue lock, for
  each of the 256 pairs; perf symbols of the dense run) and about 5% in
  the sampled values of the pair's bound checker. The model's C++ stays
  at `-Os`: at `-O2` the smallcell's main C++ file alone took over 900 s
  of compiler CPU (461 s for the whole `-Os` build) and its build was
  stopped; the PE pair's library alone at
  `-O2` or `-O3` (11 s of compiler CPU) ran `test_matmul_target` in 298 and
  300 s of CPU against 279 and 250 s at `-Os`, each pair of runs side by
  side on the loaded machine, so no gain was shown. No random test was
  resized and no macrocell test moved to the smallcell. A 2-core machine
  needs more
  than 100 minutes for the same work. The wall-clock guards are 900 s for
  smallcell tests, 1,500 s for macrocell tests, 3,600 s per part or test
  of the top-k, BF16 matmul and attention targets; every test ends on its
  own cycle watchdog first. `make elab` of the macrocell needed 20.4 GB
  (585 s alone) as a flat netlist, so CI needs a machine of at least 24 GB
  with nothing else running beside the elaboration.
  Where the run's time goes (cb6c16a): the suite's 20,028 s of CPU and
  the other checks' kept the eight cores busy for nearly all of its 2,891
  s; the macrocell tests (12,589 s of CPU in `dv/test_times.txt`) can start
  only after the macrocell build, and 12,589 s on eight cores is about
  1,570 s, which with a build of about 1,300 s under that load is the
  suite's wall time; the elaboration then added 585 s alone. So the
  run's time falls with the CPU time of the macrocell tests and builds,
  with the macrocell build's own time, and with whatever runs after the
  suite. Changes of this round, each measured on its own (the shared
  machine was at a load of 25 to 40 throughout, so the figures are CPU
  seconds): the smallcell elaboration runs beside the other checks from
  the start (43 s of CPU, 0.94 GB, with the pair checked apart; 48 s and
  1.09 GB flat), and only the macrocell's runs after them; the
  causal-off prefill command runs once for `test_attn_prefill_util` and
  `test_attn_prefill_target` instead of twice (see "Build and test"): the
  two parts took 282 and 250 s of CPU on the macrocell, against 543 s for
  the whole former target module run beside them and 298 s for the
  utilization module in the last expected times, with the same cycle
  figures for the causal-off run and the causal run at Q_POS0 0 (the
  causal run at Q_POS0 64, now a simulation of its own, ends 55 cycles
  earlier); the macrocell elaboration can start beside the last phase
  of the suite (see "Build and test"); one task drives the five stall
  patterns of each AXI agent (identical simulation logs of twelve
  smallcell tests; 0 to about 10% less CPU on those with stalls:
  `test_dma_random` 23 and 25 s against 24 and 28 s); the coverage builds
  put no line or branch points in the bound checkers, which the report
  never counted (`doc/coverage.rst`, "Build and collection"; four
  smallcell tests 171 s of CPU against 185 s on the coverage build, every
  `rtl/` point and cover point of their data unchanged). Measured and not adopted: the smallcell
  coverage build at `-O1` instead of `-Os` took 494 s of compiler and
  Verilator CPU against 937 s, but its tests ran 11% slower (four tests
  side by side on the two builds: 277 s against 250 s of CPU), so the
  saving is spent again in the smallcell tests (about 4,000 s of CPU in
  the coverage run). Not measured in this round (the macrocell builds need
  the memory lock, which other work held for most of it): the macrocell
  model with `--threads`, the macrocell build at `-O1`, and the macrocell
  elaboration with the pairs as boxes to its end (see "Build and test").
  A multi-threaded model would add CPU time to a run that is CPU-bound to
  its end: the macrocell top-level tests of `dv/test_times.txt` (11,758 s
  of CPU with the prefill parts) scheduled longest first on eight free
  cores end 16 s after their CPU time divided by eight (1,486 s against
  1,470 s), so there is no idle tail for threads to use.

Weaknesses:
- Lockstep command processors (a feature of the next release, built):
  `test_lockstep_selftest` drives the
  comparator's self-test (`LS_INJ`) of every output group at log, abort and
  fatal severity, inside and outside a job and masked, and checks the
  detection latencies of the command processor page from the arm pulse;
  `test_lockstep_traffic` requires that no LOCKSTEP event is raised under
  random jobs of several engines with aborts, deadlines, DMA errors and
  resets; `test_lockstep_upset` inverts the register behind `cp_busy` of
  either copy for one cycle and checks the one STATUS event in t+4 and
  `fault_fatal` in t+8. No test corrupts internal state of a copy or an
  output of the other four groups, and the upset test reads `busy_reg` of
  `nh_cmdproc` (a rename fails it); the FLT_STATUS update at t+7 is
  checked by register reads, not to the cycle; the driver's
  `nh_npu_lockstep_selftest()` is compiled only. Every other top-level test
  runs with the pair and its checker's `a_copies_agree` (the copies agree
  in every compared bit in every cycle).
  The pair doubles the command processor (see "Measured results"); the
  comparator's lines are not yet in the mutant candidates. With the pair,
  Verilator -Wall and slang ran on the smallcell and on `nh_cp_lockstep`
  alone at AXI_DATA_W 64, 128 and 256 (LOCKSTEP 0 and 1), not on the whole
  macrocell.
- `test_vec_fp_drain_mix` checks the cost of the vector unit's order hazard
  (three drain cycles per MA item beside a streaming floating-point drain)
  as a bound on the drain's held cycles in the window of one AFFINE, with
  the item's scratchpad beats and the per-command costs of "Sources and
  credits" added and the held cycles of the same drain alone; the page
  states no total, so the bound is the test's sum of the page's costs (a
  first form without the scratchpad beats failed on the macrocell: 253 held
  cycles against 195, on the unchanged vector unit of this release). In the smallcell no drain
  streams: a 4x4 tile's drain, INT8 or floating-point, is accepted at about
  one vector per four cycles (a 128x16 MATMUL with K 1 drains 512 vectors in
  about 2,040 cycles, the vector unit holding it in 56% of them), so there
  the bound is dominated by the drain's own holds and is weak. Only items
  that enter register 1 once (elementwise VECs) are counted: re-entries of
  the function loops and the row passes do not show at the top level. The
  lane items' entry cycles are the VECTOR engine's `progress` pulses less
  one.
- FP8 inputs: no test poisons an FP8 operand word (the model raises
  NotModelled for it), injects a checksum error on an FP8 tile (the
  checksum does not cover floating-point tiles) or runs HM_K on K-major
  FP8 operands; the FP8 rate is measured on rows of 256 bytes only (not on
  the 512-byte strides where the B side runs a group ahead); every INT8
  byte passes the FP8 bypass select in the emitter's E2 stage, and the
  operand sequencer's worst path has +94.2 ps; the FP8 macrocell runs
  were made on the design before the INT4 upper-half change of the
  operand sequencer (the smallcell ones after it).
- FP8 outputs: OUT_F8 is a header bit (word 1 bit 7) because the ARRAY
  flags word has no free bit (its one reserved bit is SPARSE); no register
  tells software that FP8 outputs exist (VERSION is unchanged). ATTN's
  OUT_FMT is not extended (INT8 or BF16). The conversion's shift select
  costs about 54 ps on the lane's conversion path (reg2reg 856.6 ps
  against 910.6 ps, `make syn-block-vec_lane`); the whole vector unit and
  the macrocell were not synthesized with it. The macrocell runs a subset
  of the `test_fp8_out_*` cases (the smallcell all of them); in
  `test_fp8_out_abort_drain` on the macrocell only one of its six aborts
  lands inside a tile's drain, so that case has little margin. The
  checksum of an INT8 or
  INT4-weight layer with an FP8 output is compared as for any output of
  those inputs (its sums are INT32).
- Probability-mass SELECT: its second bin scan reads the histogram entries
  of the FIFO RAM in bin order, one per cycle, until the cumulative mass
  reaches T (at most 64 reads, a bounded pass over a fixed-size table, not
  a prefix-sum structure, which would cost about 8,000 flop cells); the
  maximum pass adds a tree of 10-bit key compares beside the selector's
  32-bit comparators; the top-level MASS tests take their expected values
  from the model (its exact-fraction second formulation is in the model's
  self-tests only), and their boundary cases detect mass errors of about
  one P step, not of one mass unit; no MASS case runs in the SELECT unit
  bench.
- Keep-list descriptors of different DMA channels run one at a time on the
  shared reader (the attention's K and V gathers serialize); a sparse
  smallcell gather issues one row per bit length of the index gap.
- The attention sequencer issues at most one sub-command every three
  cycles, at most four outstanding per engine; a flagged head makes V be
  read a second time (the late PV stream fetches whole V rows); after a
  failing sub-command one already picked sub-command may still issue.
- The function evaluation unit's abort acts on its lane path only (no
  vector taken, no register loaded, valid bits cleared while `abort_req` is
  high); its row path still answers every request taken before an abort,
  and the requesters (`nh_vec_rowp`, `nh_vec_att_scl`) drop the answers.
  Its abort input is the vector unit's boundary register `abort_q`; its
  other inputs (register 8's vector and metadata, the row-path request
  registers) are not registered again at its boundary.
- The vector unit registers `abort_req` at its boundary (`abort_q`), so its
  logic drops its work one cycle after `abort_req` rises: a handshake of
  `ti_*` or `dr_*` and a read response in that first cycle are taken (and
  dropped in the next), a poisoned response then counts as consumed, and
  `quiesced` rises at most `NH_SPAD_RD_LAT + 2` cycles after the abort
  (`NH_SPAD_RD_LAT + 1` before); in that first cycle no request is
  presented and the store's grants to the readers are masked with
  `abort_req` itself, and the readies and completions are masked with
  `abort_q` from the next (vector unit page, "Abort, busy and quiesce").
  Of the 48 smallcell top-level tests selected by `-k vec -k attn -k abort
  -k poison -k softmax -k layernorm -k drain`, 46 log the same transactions
  in the same cycles as before this change; `test_poison_default_sev` and
  `test_poison_consumers_default_sev` log the POISON event of the work an
  abort dropped one cycle later. In the macrocell `test_abort_drain`,
  `test_vector_during_drain` and `test_vec_fp_drain_mix` pass and
  `test_vec_rate` gives the figures of its known failure unchanged. No
  test measures the vector unit's abort-to-quiesced latency itself.
- `test_abort_drain` and its INT4, BF16, FP8 and FP8-output variants
  (`dv/env/nh_abort_drain.py`) count an abort as inside a tile from the
  cycle `abort_req` rises, while the vector unit's abort acts one cycle
  later (a drain vector accepted in that cycle still enters): a round can
  count as inside a tile when for the vector unit the tile had ended. In
  the smallcell `test_abort_drain`'s one such round is of that kind (with
  the cycle counted as the vector unit counts it, none of 16 rounds lands
  inside a tile), so it no longer kills mutant M08 (the drain row counter
  not cleared by the abort), which `test_int4_abort_drain`,
  `test_fp8_out_abort_drain` and `test_attn_many_abort` kill; the
  detection and the stimulus are not yet corrected.
- Transposed VEC stores of whole words (the corner-turn path): a poisoned
  operand word leaves written the column blocks of its row group that came
  before it in the walk, rows after the poisoned row included (nothing of
  its block or later); no test drives poison on this path. In the
  macrocell the whole-word path (32 column words, `RPV` 2) and the
  overlapped rows run in `test_vec_rate` only (the transposed CVT and the
  row operations of its cases).
- SOFTMAX and LAYERNORM: pass 1 runs at one vector per cycle, passes 2 and
  3 loop through the lane's register 1 (five to six pipeline cycles per
  vector for INT8 and BF16 rows); the next row's pass 1 is overlapped with
  the current row's passes 2 and 3 (two sets of row scalars), but each
  row still waits for its pass 3 scalar after its pass 2 (about 78 cycles
  in the smallcell, 90 in the macrocell), which two rows in flight cannot
  hide for short rows, so the specification's SOFTMAX and LAYERNORM bounds
  are missed; `test_vec_rate` measures it (a listed known failure),
  `test_vec_softmax_poison` poisons their operands. The claim that the
  row-reduction unit's input is always free for a pass result rests on the
  order of the two streams, asserted in `nh_vec_rowp_chk`, not proved; the
  reduction unit admits at most two rows in flight, so one-vector rows run
  at two per tree latency, not one per cycle.
- Drain-side MATMUL extensions: an ACC_C tile's partial reads wait until
  no ARRAY item is in the pipeline and no output slot is used (so
  consecutive ACC_C tiles serialize, about 14 cycles plus the read latency
  each); IMP_HEAD tiles drain at one vector per 4 x RPV cycles, head
  indices at or above `MAX_HEADS` are not sent, and IMP_HEAD on the
  integer output path sends sums of +0. No test holds the head stream or
  aborts during an ACC_C or IMP_HEAD command (`test_matmul_acc_c_poison`
  poisons a partial). IMP_HEAD without GROUPED (every column to head
  IMP_HIDX) runs in `test_matmul_imp_head_one` and in the PV of the MANY
  tests with IMP_EN, in the smallcell only.
- `nh_cg_reg`'s two views agree when `en` and `d` come from logic on
  `clk`, which holds for every user (`make formal` proves the equivalence
  with a free clock); the suite simulates only the enable view, the
  gate-level runs the gated one. A zero-delay gate-level simulation of a
  flattened block netlist (the function evaluation unit alone) showed a
  race in the clock-gate cell: the flow buffers `clk` at the gate's AND
  but not at its latch, so with zero cell delays the latch opens before
  the AND's clock falls and the gated clock pulses; ideal-clock timing does
  not report it. The whole-smallcell gate-level runs passed.
- Attention VEC operations: no test issues ATT_IMP with no row taking
  part (the +0 updates are built, not tested); the MANY and CAUSAL fields
  of ATT_P1 and ATT_P2 are not in the model's VEC operations
  (`dv/model/nh_vec_att.py` rejects them), so they are checked only
  through MANY ATTN commands at the top level; `nh_vec_att` accepts up to
  max(MAX_HEADS, ARRAY_ROWS) rows with a 32-bit ROW_MASK, more than the
  sequencer issues (row groups of at most MAX_HEADS rows).
- The VECTOR window's 16-cycle bound for a VEC's first item assumes the
  first reads are granted when presented (no bank conflict with a
  higher-priority client, no parameter or ACC_C read and an idle head
  stream meanwhile); in the smallcell two CVTs of `test_vec_drain_wait`
  entered at exactly 16 cycles after losing bank conflicts to the operand
  sequencer, so the test's margin is zero.
- The macrocell simulation model is built with Verilator's hierarchical
  verilation (the PE pair as a block), which needs the internal option
  `--hierarchical-params-file` (an empty file) for Verilator 5.052 to use
  the block; a later Verilator may change it (`dv/run_tests.py --flat`
  builds the former model). Coverage builds stay flat (the block's
  coverage counters are wrong).
- M12's equivalence proof makes the PE pairs black boxes; it is sound
  because the mutant changes `nh_mac_array.v` only, which the mutant
  runner guarantees and the proof file does not check.
- One FP32 multiplier and adder per lane: an item of the VEC floating-point
  path (multiply first) beside a streaming floating-point drain (add
  first) costs the drain three cycles instead of one (its own, the one
  four cycles before and the one three after it), and a VEC's first item
  beside a floating-point drain enters up to four cycles later than the
  VECTOR window's 16 (the reserved cycle repeats until the hazard has
  passed). LAYERNORM's AM entries would meet the same hazard against their
  own re-entries (not measured: the row-pass controller does not use them).
- EXP, RECIP and RSQRT take one lane cycle per vector, but `test_vec_rate`
  still measures them above their bounds (EXP to INT8 333 cycles against
  304, RECIP and RSQRT to BF16 519 and 587 against 432): not analyzed; the
  working-set refill at the start and, for outputs of more than one slot,
  the 16 output slots over a function item's longer credit loop (about 25
  cycles) are the candidates.
- Lines of logic (lines that are neither blank nor comments, port and
  wire declarations included) against the coding standard's "about 600":
  every module but `nh_npu_top` is below it (the largest `nh_dma_dp` 597,
  `nh_dma_walk` 587, `nh_opseq` 573, `nh_topk` 564, `nh_vec_eng` 555);
  `nh_npu_top` has 1,316 such lines, most of them named port connections
  of its unit instances and wire declarations, with few statements of
  logic, and is not split. Some moved code of the attention sequencer
  (`nh_attn_many`, `nh_attn_seq`, `nh_attn_many_rfq`) still declares
  several names in one statement.
- MANY's refetch walkers scan a pair's rows one per cycle (at most
  ARRAY_ROWS cycles per pair and stage); with one kept head PV(j) waits
  for the PVRs of pair j - 1 (the head-table order); the split slot rule
  that would let QK^T of pair j + 2 follow PV(j) without waiting for its
  completion is not built (no gain while the vector unit bounds the
  passes).
- The MANY scheduler's pick (`nh_attn_many_pick`) is its own beside the
  decode scheduler's (the completion tracking, error state, offer register,
  K and V chunk counters and memory addresses are shared since the split),
  and its descriptor builder (`nh_attn_many_desc`) repeats field packing
  of `nh_attn_desc`, as the streamed form's `nh_attn_kvs_desc` and its
  scheduler `nh_attn_kvs` repeat parts of both (the descriptor assembly,
  the DMA chunk fields, the pick and the counters of issued and completed
  sub-commands; one command runs at a time, so one set could serve all); the attention sequencer's narrowed scratchpad and count widths
  (`BADDR_W + 1` bits) are exact because the setup checks refuse every
  command out of range;
  `test_attn_many_refetch_slverr` repeats about 30 lines of
  `test_attn_refetch_slverr`.
- `array_busy` stays high while a VEC item holds an output slot.
- The B lead of the operand sequencer still leaves two bank-conflicting
  groups per tile of the BF16 target (2,040 empty cycles); a GROUPED column
  range not aligned to 8 elements costs a short group; a nibble-plane A word
  is read twice.
- The importance-table update path stalls the stream for up to 3 cycles
  when one entry is updated twice within 3 beats (each update rounds on the
  previous result and the adder loop is 4 cycles); updates of different
  entries, also of one RAM word, run at one beat per cycle.
- IMP_STORE writes about one word per 3 cycles in the smallcell.
- The checksum unit covers INT8 and INT4-weight tiles (not BF16); no test
  corrupts a drained INT4 sum, and INT4 checksum injection corrupts only
  the even channel of the chosen PE. The checksum compare reports
  about nine cycles after a tile's last drained vector, so rows of a
  corrupted tile may already be in the scratchpad (the job aborts, no
  record is written). The macrocell synthesis reports only its five worst
  paths, all elsewhere, so the slack of the injection paths is not known.
- The longer floating-point lane leaves 2 of the vector unit's 16 output
  slots for bank conflicts (7 before).
- The smallcell DMA keeps at most 64 read beats in flight (16-beat bursts,
  four IDs), so its R occupancy falls with memory latency (no smallcell
  target exists).
- With the shared offer register, an engine that lowers `cmd_ready` without
  taking a command would hold off offers to every engine (every engine of
  this release keeps it high until it takes one; `nh_eng_port_chk` asserts
  it on the issue port of the DMA's four channels, the operand sequencer,
  the vector unit, the SELECT engine and the attention sequencer).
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
- A DMA keep-list index word counts as consumed when the walk uses its row
  (every other poisoned word that a scratchpad client has received before
  an abort raises the client's POISON event also when the abort comes
  first): an index word read ahead and not yet used when the abort comes
  raises nothing. For a VEC dropped by an abort the info is the first
  poisoned operand word returned, not the first in item order when two
  words of one VEC are poisoned. The vector unit's block figures are from before the
  tag delay lines of its VEC operand reads (word address per lane) that
  this takes; it was not synthesized again.
- Not raised by any test: the operand sequencer's POISON and CHECKSUM at log
  severity, QUIESCE at a severity other than fatal. An abort during a
  table load without a poisoned word is covered by checkers only. The scrubber tests run on the smallcell only (a macrocell
  walk is 65,536 words).
- onnxruntime's CPU provider has no BF16 MatMul or Conv: the BF16 tests
  cross-check against its FP32 operators on exactly widened operands within
  a bound (the model is bit exact).
- The model does not compare the SELECT engine's DESC info (queue slot),
  models poisoned words only in the cases of `doc/model.rst` ("Double-bit
  errors"; the others raise NotModelled), and does not model a partial
  IMP_LOAD/IMP_ADD; the pruned three-layer
  job (`test_pruned_layers`, smallcell) reads 95.4% of the dense job's bytes
  in 72.0% of its cycles, a small job dominated by weights and descriptors.
- The gather target writes every gathered row to one scratchpad row (1 MiB
  of rows is twice the scratchpad); the AXI traffic is that of a real gather.
- The watchdog counts an open job whose ring is empty, or a fetch slower than
  `WDOG_LIMIT`, as a stall of the command processor.
- Register address bits 1:0 are ignored; `$isunknown` checker rules never fire
  in a two-state simulator.
- The reference model runs one job at a time and cannot predict data races
  between engines or timing-dependent semaphore outcomes.
- A semaphore wait that can never be satisfied is detected only with a full
  queue (command processor page, "Semaphores"): while the rings hold no
  more descriptors the job waits for its deadline, the watchdog or a
  software abort. The detector takes its event's job from the head entry's
  JOB field, read without a parity check, and the
  command processor's checker repeats the 16 cycles of `DL_CYCLES` as its
  own constant. The model has no cycle timing, so a deadline that expires
  within the detection window is not predicted.
- A DMA beat built into the W buffer with poisoned data counts as consumed
  (POISON is raised) also when the abort empties the buffer before its AW
  is sent; errors of a dropped descriptor's bursts that arrive after the
  abort's first cycle raise nothing; no checker asserts the channel's "one
  event per descriptor" on the abort path.
- The vector unit's POISON of an ACC_C partial on the abort path and a
  poisoned attention-operation operand at the default severities are not
  driven by any test (`test_poison_default_sev`'s ACC_C rounds see the
  event leave before the abort; its operand-sequencer and ACC_C rounds
  pass on the design before the abort change too).
- `test_dma_poison_abort`, `test_reg_port_reset` and
  `test_poison_default_sev` read internal signals of `nh_npu_top` (the
  synchronized register reset and the fault event vectors), so a rename
  there fails them.
