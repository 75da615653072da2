Command processor (``rtl/cmdproc``)
===================================

The command processor fetches descriptors from the two rings, keeps up to
16 of them in a parity-protected queue, issues them to the engines in order
per engine and out of order across engines, executes the CTRL opcodes,
supervises jobs (deadline, completion record, interrupt) and runs the abort
sequence. Formats and statuses are those of :doc:`../descriptors`; the ports
are those of :doc:`../interfaces` ("Engine issue ports", "Fault event
ports", "Command processor memory port", "Register file to command
processor").

Blocks
------

=============== ===============================================================
Module          Function
=============== ===============================================================
nh_cmdproc      Top of the unit: input registers, status output registers,
                instances. One module boundary (the lockstep pair repeats it,
                see "Lockstep pair").
nh_cp_fetch     Ring state (fetch index, consumer index, halted flag, ring
                state), ring selection, ring 0 priority hold and requeue,
                burst calculation, ``cp_rd_*`` requests, R beat assembly into
                a descriptor staging register, queue write stage and burst
                commit.
nh_cp_queue     Descriptor storage: 16 x (512 data bits + 16 parity bits),
                each entry on its own gated clock (``nh_clock_gate``),
                parity generation at write, parity error injection, the one
                read port (AND-OR select on a registered one-hot slot) and
                its parity check for the issue stage.
nh_cp_decode    Combinational decode of a descriptor in the write stage:
                issue class, ordering attributes, semaphore fields, static
                status (DESC_ERR, NO_ENGINE).
nh_cp_sched     Scoreboard: entry states, dependency matrices, pick,
                completion stages, retirement, head and tail pointers,
                detection of a wait that can never be satisfied.
nh_cp_sem       The 16 counting semaphores.
nh_cp_issue     Issue stage: parity and job checks, CTRL execution, the
                shared offer register (``cmd_valid``, ``cmd_desc``,
                ``cmd_tag`` of every engine port), parked commands and their
                retry into the issue stage.
nh_cp_job       Job state, cycle counter, deadline, JOB_END record write
                (``cp_wr_*``), ``cp_irq_done``, abort sequence and quiesce
                timer.
nh_cp_flt       Fault event pending registers and the ``flt_*`` port.
=============== ===============================================================

Parameters: ``AXI_DATA_W`` (64, 128, 256 or 512) and ``ENG_PRESENT`` (one
bit per ``NH_ENG_*``, default ``9'h13F``: DMA0..DMA3, ARRAY, VECTOR and CTRL
present, SELECT and ATTN absent). Both are checked at elaboration (the CTRL
bit must be set). ``nh_cmdproc`` has a local constant ``FLT_ABORT_WINDOW``
(8 cycles, see "Fault events").

Data flow::

  cp_rd_data --> [in reg] --> staging --> write stage --+--> nh_cp_queue (data, parity)
                                          (decode)      +--> nh_cp_sched (state, deps)
                                                                  |
                                            pick (oldest ready) <-+
                                                  |
                                              s2 regs --> nh_cp_issue --> offer reg --> engines
                                                  ^             |
                                                  +-- parked <--+  (engine not ready)
                                                                |  \
                                              CTRL, errors -----+   +--> nh_cp_job (JB, JE)
  cpl_valid --> [in reg] --> C1 (find entry) --> C2 (complete, semaphores, status)
                                                          |
                                                  retire (head) --> RING_CONS

Rings, fetch and wrap
---------------------

Each ring has a fetch index beside its consumer index (``RING_CONS``). The
fetch index counts descriptors committed to the queue; the consumer index
counts retired descriptors. Both wrap at ``RING_SIZE`` (1..65535). A ring is
eligible for fetch when it is enabled, not halted and its fetch index
differs from ``RING_PROD``; ``ctrl_enable`` and ``spad_init_done`` gate all
fetches, and nothing is fetched while an abort runs, after a fatal fault,
while a fetch error waits for its abort, or while a requeue waits (below).

Ring selection: at a fetch boundary (after reset, an abort or a requeue,
and after a burst whose last written descriptor is a JOB_END) the fetch
takes ring 0 if eligible, else ring 1. A burst that wrote a JOB_BEGIN
without a static error (and no JOB_END after it) leaves the boundary: the
fetch then stays on that ring until it fetches a JOB_END, so a ring 0 job
never starts inside a running ring 1 job. A descriptor outside a job
(anything but a JOB_BEGIN without a static error at the boundary; a
JOB_BEGIN with a static error starts no job) leaves the fetch at the
boundary. The fetch runs ahead of
execution across a job boundary: the next job's descriptors (possibly from
ring 1) are prefetched while the current job runs. A ring that is disabled
or empty in the middle of a job stalls the fetch until software adds
descriptors or enables it (or until the deadline or an abort).

Ring 0 priority at the job boundary (the architecture's rule: ring 0 wins
at every job boundary when it has work). Ring 0 has work when it is
enabled, not halted and its ``RING_CONS`` differs from its ``RING_PROD``
(fetched or not). While no job is active and ring 0 has work
(``hold_r1``), no ring 1 JOB_BEGIN is picked, so the decision is taken at
the pick of the JOB_BEGIN, which is the start of the job. A ring 1 job
prefetched before ring 0's work arrived sits behind that held JOB_BEGIN;
everything younger than a JOB_BEGIN waits for it (barrier), so when the
held JOB_BEGIN is at the queue head no entry of the queue has been picked.
Then, once the fetch is idle (no new burst starts while it waits), the
requeue flushes the queue and sets both fetch indices to their consumer
indices and the fetch to the boundary: ring 0 is fetched first, and the
ring 1 job is fetched again after it. A requeue costs one descriptor fetch
round trip; it happens only when ring 0's work arrived after ring 1's next
job was fetched. Ring 1 descriptors outside a job are not held (they
complete with DESC_ERR in the issue stage without side effects on the
engines).

Burst calculation (one state per step, the fetch is not on the issue path):

#. ``F_PICK``: choose the ring.
#. ``F_CALC``: pending = ``(PROD - fetch index) mod SIZE``, room to the ring
   end = ``SIZE - fetch index``, address = ``RING_BASE + 64 * fetch index``.
#. ``F_LEN``: n = min(4, pending, room to the ring end, descriptors left in
   the 4 KiB page, free queue entries); ``cp_rd_len = n * 512 / AXI_DATA_W -
   1``. A burst therefore never passes the ring end (the next burst starts
   at index 0) and never crosses 4 KiB (``RING_BASE`` is 64-byte aligned).
#. ``F_REQ``: ``cp_rd_valid`` until ``cp_rd_ready``.
#. ``F_DATA``: R beats, assembled into the staging register; each complete
   descriptor is written in the next cycle into queue entry ``tail + k`` as
   a speculative entry (written, not committed).
#. ``F_DONE``: one cycle after the last write the burst is committed: if
   every beat had RRESP OKAY, its entries become valid, the tail advances by
   the number written and the fetch index advances (wrapping at the ring
   end). If any beat had another RRESP, nothing is committed (the entries
   are dropped) and the fetch error is held (ring, burst address) until the
   abort flush.

A descriptor after a JOB_END in the same burst is not written; it is
fetched again by a later burst once the ring is selected again. Only one
read burst is outstanding.

Ring state (``ring_state``): halted after an abort of the ring's job until
``ring_restart``; running while the enabled ring has pending descriptors
(``RING_CONS`` differs from ``RING_PROD``), descriptors of the ring are in
the queue, or the fetch is inside one of the ring's jobs; idle otherwise.

Queue entry format and issue states
-----------------------------------

========================= ====== ==================================================
Field                     Bits   Meaning
========================= ====== ==================================================
descriptor                512    the 16 words as fetched (nh_cp_queue)
parity                    16     even parity of each 32-bit word, computed at write
valid / spec              1 + 1  committed / written by the burst in progress
picked                    1      selected by the pick stage (issued)
done                      1      completed (engine completion or local)
dep_cpl row               16     older entries that must complete first
dep_iss row               16     older entries of the same engine not yet picked
eng                       4      issue class (``NH_ENG_*``); CTRL for error entries
is_jb, is_je, barrier     3      JOB_BEGIN, JOB_END, barrier (FENCE, JOB_BEGIN,
                                 JOB_END)
kl_rd, kl_wr, kl_slot     1+1+4  keep-list slot read / write
attn, ftab                1 + 1  ATTN, FTAB_LOAD
wait_en/sem, sig_en/sem   10     semaphore fields
st                        8      static status (OK, DESC_ERR, NO_ENGINE)
ring, idx                 1 + 16 ring and ring index (fault address)
========================= ====== ==================================================

Issue states of an entry: free; written (spec); waiting (valid, not
picked); issued (picked, not done); completed (done, not retired); retired
(free again). Entries retire from the head in queue order, one per cycle;
the queue order of one ring is its ring order, so ``RING_CONS`` of the
descriptor's ring advances by one at each retirement.

Issue classes: DMA0..DMA3 (DMA, by the CHAN field), ARRAY (MATMUL, CONV,
DWCONV), VECTOR (VEC, FTAB_LOAD), SELECT (SELECT, IMP_CLEAR), ATTN (ATTN),
CTRL (NOP, JOB_BEGIN, JOB_END, FENCE). A descriptor with a nonzero static
status is classed CTRL: it never reaches an engine port and completes in the
issue stage.

Hazard rules
------------

When an entry is written, its two dependency rows are computed against
every older entry ``j`` still in the queue (valid or speculative):

* ``dep_cpl[j]`` is set when ``j`` is not completed and

  * ``j`` is a barrier (FENCE, JOB_BEGIN, JOB_END): nothing younger issues
    before it completes; or
  * the new entry has the FENCE flag or is a barrier: it waits for every
    older command; or
  * the new entry reads keep-list slot ``s`` (KL_EN with DMA, MATMUL, CONV,
    DWCONV or ATTN) and ``j`` writes ``s`` (KL_EN with SELECT); or
  * the new entry writes ``s`` and ``j`` reads or writes ``s``; or
  * the new entry is SELECT or IMP_CLEAR and ``j`` is ATTN (importance
    tables; IMP_CLEAR is included because clearing the tables races an
    older attention update in the same way); or
  * the new entry is ATTN and ``j`` is any SELECT-class command (SELECT,
    IMP_CLEAR, IMP_STORE, IMP_LOAD, IMP_ADD): an ATTN with IMP_EN needs the
    tables cleared or loaded by a completed command, and its updates must
    not race an older top-k that reads the scores; or
  * the new entry is VEC and ``j`` is FTAB_LOAD; or
  * the new entry or ``j`` is an ATTN and their resource masks meet: an
    ATTN names ARRAY, VECTOR, ATTN and the DMA channels of its K_CHAN and
    V_CHAN fields, any other engine command its own engine, CTRL commands
    and entries with a static error status nothing (the ATTN reservation,
    attention sequencer page, "Reservation").

* ``dep_iss[j]`` is set when ``j`` has the same issue class and is neither
  picked nor completed (in order per engine).

A column clears when entry ``j`` completes (``dep_cpl``) or is picked or
completes (``dep_iss``; an entry completes without a pick only when its
wait can never be satisfied, see "Semaphores"), including in the cycle the
row is written. An entry is ready
when both rows are empty, its semaphore (if WAIT_EN) is available, its
engine is free for a pick (see "Issue pipeline and latency") and, for
JOB_BEGIN, the fault event port is quiet (see "Fault events"). The rules come only from the opcode and
KL_SLOT/KL_EN (and the channel fields of ATTN); they hold whether or not
an engine is present in ENG_PRESENT (an absent engine's commands have a
static status and name no resource).

Issue pipeline and latency
--------------------------

======== =================================================================
Cycle    Action
======== =================================================================
P        pick: the oldest ready entry from the head (one-hot, rotating from
         the head); loads the issue stage registers, the one-hot slot
         included; marks it picked; registers the semaphore decrement
S2       issue stage: AND-OR read of the entry and its parity on the one-hot
         slot, parity check, job check; loads the offer register (when the
         engine shows ``cmd_ready`` and the register is free), or parks the
         command, or executes CTRL, or completes with an error status
P+2      ``cmd_valid`` high at the engine
======== =================================================================

* Write stage to first possible pick: 1 cycle. Pick to ``cmd_valid``: 2
  cycles.
* Engine ``cpl_valid`` in cycle c: the input register presents it in c+1,
  where C1 finds the oldest issued entry of that engine; in c+2 C2 marks it
  completed, signals its semaphore and clears its dependency column; the
  dependent entry is picked in c+3 and its ``cmd_valid`` rises in c+5.
* Last R beat of a burst in cycle c: staging in c+1, queue write in c+2,
  commit in c+3, first pick of the burst's entries in c+4.
* CTRL commands complete one cycle after their issue stage, so back-to-back
  CTRL commands pick every cycle; a command behind a FENCE is picked 3
  cycles after the FENCE's pick.
* Semaphore: the decrement is applied one cycle after the pick; the
  availability seen by the pick already subtracts a pending decrement.

Cycle budget: one pick per cycle is sustained when engines are ready. The
engine ports share one offer register (:doc:`../interfaces`, "Engine issue
ports"): ``cmd_desc`` and ``cmd_tag`` are the same on every port and at
most one ``cmd_valid`` is high. The pick of engine e needs ``cmd_ready`` of
e in the pick cycle, no command of e in the issue stage or parked, and no
fault event of the unit pending or in its answer window (see "Fault
events"). A pick in the cycle in which e takes its offer is allowed: the
issue stage, one cycle later, sees from ``cmd_ready`` whether e has room
for the next command. The issue stage loads the offer register only when
e shows ``cmd_ready`` in that cycle and the register is free (empty or
taken in that cycle); otherwise the command is parked: its slot, ring and
index are kept per engine, and once e shows ``cmd_ready`` again (and the
offer register is free) it re-enters the issue stage in place of a pick,
is read from the queue again and checked again (its entry is not
rewritten while it waits, and a JOB_END waits for it). A parked command is
already picked: its semaphore was taken and younger commands of its engine
stay behind it. Engines hold ``cmd_ready`` high until they take a command,
so an offer is taken in its first cycle. One engine alone takes a command
every second cycle, and two or more engines interleaved (or CTRL commands)
take one command per cycle in total.

The unit test bench's ``test_cp_issue_rate`` checks these rates in both
configurations (AXI_DATA_W 64 and 256): with engines always ready and the
queue filled behind a FENCE that waits for a slow DMA0 command, 12 commands
rotating over DMA0..DMA3, ARRAY and VECTOR must reach their engines within 12
cycles and 12 commands to DMA1 alone within 23 cycles; it prints both figures.
The checker covers picks in consecutive cycles (``c_pick_back_to_back``).
Retirement is one per cycle; the queue write stage takes one descriptor per
cycle (a 512-bit AXI beat); fetch is limited to one burst of up to four
descriptors per memory round trip (one read outstanding, by the port's
specification), and the queue holds 16 entries so that execution does not wait
for fetch while a job's commands run.

Semaphores
----------

Sixteen 8-bit counters, cleared when JOB_BEGIN issues and at the abort
flush. A WAIT_EN command is picked only when its semaphore is available and
the pick decrements it. A SIG_EN command increments its semaphore when it
completes (engine completion, or completion in the issue stage, including
completions with an error status, so that a logged error does not hang the
job). Up to nine completions per cycle may signal; a count that would pass
255 saturates, the job status takes DESC_ERR (if still OK) and a DESC fault
event is raised with the mask of the overflowed semaphores in its info
field.
A descriptor with a nonzero static status takes no semaphore: it does not
wait for WAIT_SEM; with SIG_EN it signals at its completion. Nor does a
descriptor outside a job, on either ring: one that the fetch takes at the
job boundary and that is not a JOB_BEGIN without a static error, nor after
one in its burst (see "Rings, fetch and wrap"; the descriptors behind a
JOB_BEGIN that failed its static check are among them, since it starts no
job and leaves the fetch at the boundary). No job is active when it reaches
the issue stage (every older entry is at or before the last JOB_END or a
JOB_BEGIN that failed its static check, both barriers), so the job
check fails it: whatever WAIT_EN says it does not wait and decrements
nothing, completes with DESC_ERR and a DESC event with its descriptor
address and JOB field, is issued to no engine and retires, advancing its
ring's ``RING_CONS``; no abort starts, and the next JOB_BEGIN starts its job
normally. With SIG_EN it signals at that completion, on the counts the last
job left (the next JOB_BEGIN clears them). The fetch marks such a
descriptor in the queue write stage (``wr_outside``, with the decode's
``wr_jb_ok`` of the written descriptor: a JOB_BEGIN without a static error)
and the decode drops its WAIT_EN there, as it does for a static error.

Wait distance. Entries retire in queue order, so a waiting entry holds every
younger entry behind it, and while it waits at most 15 younger descriptors
of its ring are fetched. The command that signals a waiter must be older
than the waiter or among the 15 descriptors after it in its ring, and a
younger signaller must not be ordered after the waiter (by its issue class,
since commands of one class are picked in order, by a FENCE or job marker
between them, by its FENCE flag or by an implicit hazard). Otherwise the
wait can never be satisfied, and the scheduler detects it once the queue is
full: every queue entry is valid, no command is in flight (picked and not
completed: in the issue stage, parked, offered, at an engine, in a
completion stage, or a JOB_END with its record write), the fetch is idle, no
entry is eligible for a pick (its dependency rows empty and its semaphore,
if WAIT_EN, available), no abort runs and the unit's fault event port is
quiet (see "Fault events"), for ``DL_CYCLES`` (16) consecutive cycles. In
that state no semaphore can change and no entry can retire until an abort.
The oldest entry, the queue head, then waits on a semaphore; it completes
with DESC_ERR in the issue stage without being issued and without taking the
semaphore (with SIG_EN it signals at its completion), and a DESC event is
raised with its descriptor address. At the default severity (abort) the job
aborts: no record, and the capture names DESC and the waiting descriptor's
address. At log severity the job goes on: the entries behind the head run,
and the job's completion record has status DESC_ERR. A descriptor outside
a job, behind a JOB_BEGIN that failed its static check included, never
waits (above), so a waiting head is always inside a running job. The condition is taken from registers (the scheduler's reductions
over the 16 entries), and ``DL_CYCLES`` is longer than an engine's fault
event takes to return as ``flt_abort`` after the command's completion, so an
abort already under way comes first. A wait that can never be satisfied
while the queue is not full (the rings hold no more descriptors to fetch) is
not detected: the job waits until its deadline, the watchdog or a software
abort.

CTRL commands and jobs
----------------------

* Job check at the issue stage: JOB_BEGIN is accepted only with no job
  active; every other descriptor only inside the job and with JOB equal to
  the running job's id. Otherwise the descriptor completes with DESC_ERR and
  a DESC event. A descriptor outside a job does not start or abort anything
  by itself (there is no job to abort).
* Static checks (decode): unknown opcode; for every opcode, nonzero header
  bits 31:28 of ``w0`` or 31:8 of ``w1``, and ``w1`` bit 7 (OUT_F8) on every
  opcode but MATMUL, CONV, DWCONV and VEC; for CTRL opcodes, IRQ_EN except on JOB_END, any bit of ``w1``, WAIT_EN or SIG_EN
  on JOB_BEGIN and JOB_END, and every body word the opcode does not define
  (NOP and FENCE: ``w2``..``w15``; JOB_BEGIN: ``w3``..``w15``; JOB_END:
  ``w2`` bits 3:0, ``w3`` bits 31:8, ``w4``..``w15``). DESC_ERR. A command
  for an engine absent from ENG_PRESENT completes with NO_ENGINE and a DESC
  event. Engine-level field checks belong to the engines.
* NOP, FENCE: complete in the issue stage (FENCE is a barrier).
* JOB_BEGIN (a barrier: issues when every older command completed): sets
  the job active with its id (``cp_job_id``: the running or last job's id,
  0 after reset) and ring, clears the semaphores, loads the
  deadline counter with ``w2`` (0: no deadline) and starts the 64-bit cycle
  counter, which counts while the job is active and holds otherwise.
* JOB_END (a barrier): captures the cycle count (JOB_BEGIN issue to JOB_END
  issue) and the job status (first nonzero command status in completion
  order; lowest engine index first within a cycle), waits for the boundary
  window (below), then writes the 16-byte record (bytes 0..3 job id, 4..7
  status, 8..15 cycle count, little endian). AXI_DATA_W 64: two beats at
  the record address, all strobes. 128: one beat. 256 and 512: one beat at
  the record address rounded down to the beat, with strobes on the 16
  bytes of the record's lane. It waits for the B response (not OKAY:
  CPL_WRITE event with the record address) and, after an error, for the
  event port to be quiet; then it completes: the job ends, the entry
  retires and advances ``RING_CONS``, and ``cp_irq_done`` pulses when that
  entry retires if IRQ_EN was set. A JOB_END with a descriptor error inside
  a job ends the job after the window without a record (status DESC_ERR);
  with IRQ_EN, ``cp_irq_done`` still pulses when it retires.
* Commit point: from the cycle the record write is accepted on ``cp_wr``
  the job is no longer aborted by the deadline, ``flt_abort`` or
  ``sw_abort``, so a job with a record in memory is never reported aborted.
  A software abort that arrives then takes effect after the job ends (an
  abort without a job: queue flushed, no ring halted). Only a failed record
  write (CPL_WRITE with abort severity) still aborts the job.
* Deadline: the down-counter runs while the job is active; reaching zero
  before the commit point of its JOB_END raises the DEADLINE event and
  starts the abort.

Abort sequence
--------------

Causes (taken only in state IDLE; the first three not after the commit
point of the running job's JOB_END): ``sw_abort`` (SW_ABORT event),
deadline expiry (DEADLINE event), ``flt_abort`` while a job is active,
a parity mismatch at issue (the CMDQ_PARITY event is raised by the issue
stage), a held fetch error once the failed descriptors belong to the running
job or no job is active (FETCH event, raised when the abort starts), and
``flt_fatal``. The aborted ring is the running job's ring, taken at the
flush (a JOB_BEGIN that was in the issue stage when the abort started has
made its job active by then); without a job it is the ring of the failed
entry or fetch; a software abort without a job halts no ring.

::

             cause                 drained
  IDLE -------------> DRAIN -----------------------> FLUSH
   ^                    |                              | 1 cycle
   |                    | quiesce timer expiry         v
   |                    | (QUIESCE event)            GUARD
   |                    v                              |
   |                   HALT <------ flt_fatal ---------+
   |                                                   |
   +------------- window passed, event port quiet -----+

* DRAIN: ``abort_req`` high (one level to all engines), no pick. The
  offer register and any request not yet accepted on ``cp_rd`` or
  ``cp_wr`` are withdrawn in the cycle ``abort_req`` rises (the only case
  where a valid falls without ready), so no request is offered while
  ``abort_req`` is high; the parked commands are dropped. An accepted
  read burst is received to its last
  beat and dropped; an accepted record write waits for its B response.
  Completions are ignored. DRAIN ends when every present engine has shown
  ``quiesced`` for 2 cycles, retirement is idle and the own read and write
  are answered; a request that the DMA accepted but had not yet issued on
  AR or AW is dropped by the DMA at the abort and never answered, so once
  every engine (the DMA's ``quiesced`` covers its command processor port)
  has been quiesced for 8 cycles the own request is given up. The quiesce
  timer counts from 0; ``quiesce_limit`` 0 disables it.
* FLUSH: ``abort_req`` low; queue, issue stage, completion stages,
  dependency rows (hazards) and semaphores cleared; the job ends without a
  record; the aborted ring's consumer and fetch indices are set to its
  producer index and the ring is halted (``RING_CTRL.restart`` returns it to idle); the other ring's fetch
  index is set to its consumer index, because its prefetched descriptors
  were flushed; fetch restarts at a job boundary.
* GUARD: at least ``FLT_ABORT_WINDOW`` cycles (engines drop ``quiesced``
  and late responses settle before anything new starts), and until the
  command processor's own fault events have left and the boundary window
  has passed, so a late ``flt_abort`` answering them cannot abort the next
  job. The JOB_END sequence and the fetch return to idle at the flush.
* HALT: after a QUIESCE expiry ``abort_req`` stays high and the command
  processor stays halted until reset, with ``cp_aborting`` and ``cp_busy``
  high (the drain never ended); after ``flt_fatal`` it stays halted with
  ``abort_req`` low and ``cp_aborting`` low (the engines were drained and
  the queue flushed), fetches nothing and starts no job until reset, and
  ``cp_busy`` is low.

Fault events
------------

============ ================================ =====================================
Source       Cause                            flt_info
============ ================================ =====================================
CMDQ_PARITY  parity mismatch at issue         descriptor address
DESC         static or job check, NO_ENGINE,  descriptor address; semaphore mask
             semaphore overflow, a wait that  for an overflow
             can never be satisfied
FETCH        RRESP not OKAY in a fetch burst  burst address (AxADDR)
CPL_WRITE    BRESP not OKAY on the record     record address
DEADLINE     deadline expiry                  0
QUIESCE      quiesce timer expiry             bits 7:0 engines not quiesced, bit 8
                                              read, bit 9 write, bit 10 retirement
                                              not idle
SW_ABORT     software abort                   0
============ ================================ =====================================

The descriptor address is ``RING_BASE + 64 * index``. ``flt_job`` is the
running job's id, or for a descriptor event outside a job the descriptor's
JOB field; with no job active the job controller's events carry the last
job's id. Each source has a pending register and one event leaves per cycle
in fixed priority (issue stage first; overflow masks merge while pending),
so no event is lost.

Offers and the answer window: while an event of the unit is pending or
arriving on the event port, or fewer than ``FLT_ABORT_WINDOW`` cycles have
passed since its last event, no engine command is picked, loaded into the
offer register or taken from the parked commands. A command younger than a
descriptor error of abort severity therefore never reaches an engine
before the abort; with log severity the younger commands are offered once
the window has passed.

Boundary window: the fault manager answers an abort- or fatal-severity
event with ``flt_abort``; that pulse carries no job id. The command
processor therefore starts no job (JOB_BEGIN pick) and ends no job (JOB_END
completion) until nothing of its own is pending or arriving on the event
port and ``FLT_ABORT_WINDOW`` (8) cycles passed since its last event, and a
JOB_END writes its record no earlier than 8 cycles after its issue (covering
events that engines raise with their completions). The fault manager must
deliver ``flt_abort`` within 6 cycles of the ``flt_valid`` it answers.

Registered boundary
-------------------

``nh_cmdproc`` registers every input before use except ``cmd_ready``,
``cp_rd_ready`` and ``cp_wr_ready``, which enter the handshake and the pick
in the same cycle (the interface requires them to come from flops in the
engines and the DMA). Data inputs (R beat data, last flag and response, the
B response, completion status, the injection word and bit) are captured
only with their valid or the arm pulse; control and configuration inputs
are captured every cycle. Every output is driven from a flop. ``cpl_valid``
of absent engines is ignored and their ``quiesced`` is taken as high. A
second copy with the same inputs produces the same outputs cycle by cycle
(see "Lockstep pair").

Lockstep pair
-------------

With the ``nh_npu_top`` parameter ``CP_LOCKSTEP`` = 1 (both shipped
configurations) the command processor is a lockstep pair,
``nh_cp_lockstep``: the main copy ``u_main`` (``nh_cmdproc``), a shadow copy
``u_shadow`` (``nh_cmdproc`` with the same parameters) and the comparator
``u_cmp`` (``nh_cp_lscmp``). ``nh_cp_lockstep`` holds no logic besides the
wiring. With ``CP_LOCKSTEP`` = 0 it holds the main copy only, the
comparator's event port is tied off (``flt_valid`` 0) and ``ls_inj_done``
is 0; the block then behaves exactly as before the pair existed.

=============== ===============================================================
Module          Function
=============== ===============================================================
nh_cp_lockstep  The pair: main copy, shadow copy, comparator. Parameters
                ``AXI_DATA_W``, ``ENG_PRESENT`` (as ``nh_cmdproc``) and
                ``LOCKSTEP`` (0 or 1, checked at elaboration).
nh_cp_lscmp     Comparator: the shadow's input delay line and its stretched
                reset, the delay line of the main copy's outputs, the
                registered compare per output group, the fault event register
                and the self-test injection.
nh_cp_ls_dly    One delay line of ``DEPTH`` stages (``W`` bits): control lines
                are reset and shift every cycle; payload lines have no reset
                and each stage loads only when the valid travelling beside it
                is high (datapath registers with enables).
=============== ===============================================================

Only the main copy drives the block: every output of ``nh_cp_lockstep``
toward the engines, the DMA, the register file, the scratchpad and the
fault manager is the main copy's output, unchanged and with no added
delay, so the pair has the ports, latencies and cycle behaviour of
``nh_cmdproc`` (this page and :doc:`../interfaces`) plus the self-test
and event ports below. The shadow's outputs go only to the comparator.

Delay (time diversity). The shadow runs the main copy's inputs
``LS_DELAY`` = 2 cycles later (a local constant of ``nh_cp_lockstep``):
every input of the main copy, ``cmd_ready``, ``cp_rd_ready`` and
``cp_wr_ready`` included, passes ``LS_DELAY`` registers before it reaches
the shadow, and the shadow's reset is the block reset stretched by the same
cycles (high in cycle t when ``rst`` was high in any of the cycles t-2 and
t-1). The shadow therefore reproduces in cycle t+2 the main copy's outputs
of cycle t, bit for bit. The main copy's outputs pass ``LS_DELAY``
registers in the comparator and are compared with the shadow's outputs of
the same cycle. A disturbance that reaches both copies at once (a glitch
on the shared clock, reset or supply, a particle that upsets a shared
net) meets them two cycles apart in their computation, so it corrupts
them differently and the outputs differ, as in commercial dual-core
lockstep processors, which use the same two-cycle offset. One cycle would
leave a disturbance that lasts across two clock edges able to hit both
copies in the same state; every further cycle costs one more register per
compared bit and per input bit and one more cycle of detection latency.

Inputs of the shadow (all delayed by 2 cycles in ``nh_cp_lscmp``): the
control and configuration inputs (``ctrl_enable``, ``sw_abort``,
``ring_base``, ``ring_size``, ``ring_prod``, ``ring_enable``,
``ring_restart``, ``cmdq_inj_arm``, ``quiesce_limit``, ``spad_init_done``,
``cmd_ready``, ``cpl_valid``, ``quiesced``, ``flt_abort``, ``flt_fatal``,
``cp_rd_ready``, ``cp_rd_data_valid``, ``cp_wr_ready``,
``cp_wr_resp_valid``) on control lines; the payloads on payload lines, each
qualified by its valid: ``cmdq_inj_word`` and ``cmdq_inj_bit`` by
``cmdq_inj_arm``, ``cpl_status`` of engine e by ``cpl_valid[e]``,
``cp_rd_data``, ``cp_rd_data_last`` and ``cp_rd_data_resp`` by
``cp_rd_data_valid``, ``cp_wr_resp`` by ``cp_wr_resp_valid``. The main copy
captures a payload only with its valid, so the shadow sees the same payload
with the same valid two cycles later.

Compared outputs. Every output of the command processor is compared in
every cycle from reset release on, in five groups (``NH_LS_GRP_*``,
``rtl/include/nh_defs.vh``). Control bits are compared in every cycle; a
payload is compared in the cycles in which the main copy's (delayed) valid
of that payload is high:

===== ======== ======================================= ====================== ================
Code  Group    Control bits, every cycle               Payload, while valid   Self-test bit
===== ======== ======================================= ====================== ================
0     ENG      ``cmd_valid`` (every port),             ``cmd_desc``,          ``abort_req``
               ``abort_req``                           ``cmd_tag`` while any
                                                       ``cmd_valid``
1     RD       ``cp_rd_valid``                         ``cp_rd_addr``,        ``cp_rd_valid``
                                                       ``cp_rd_len``
2     WR       ``cp_wr_valid``                         ``cp_wr_addr``,        ``cp_wr_valid``
                                                       ``cp_wr_len``,
                                                       ``cp_wr_data``,
                                                       ``cp_wr_strb``
3     FLT      ``flt_valid``                           ``flt_src``,           ``flt_valid``
                                                       ``flt_job``,
                                                       ``flt_info``
4     STATUS   ``ring_cons``, ``ring_state``,          none                   ``cp_busy``
               ``cp_busy``, ``cp_job_active``,
               ``cp_job_id``, ``cp_aborting``,
               ``cp_irq_done``, ``cp_job_begin``,
               ``cmdq_inj_done``, ``cp_progress``
===== ======== ======================================= ====================== ================

Not compared, and why:

* A payload while its valid is low. The receivers ignore it then
  (:doc:`../interfaces`), and it comes from datapath registers without
  reset that each copy loads only with a valid, so after reset the two
  copies may hold different values there without any fault.
* ``cmd_desc`` and ``cmd_tag`` of every port but the lowest present one
  (the lowest set bit of ``ENG_PRESENT``). The ports carry one offer
  register (:doc:`../interfaces`, "Engine issue ports"): the other present
  ports are wires of the same register, and an absent port's are constant
  zeros.
* The internal state. A corrupted register of one copy is found when it
  changes an output; a corrupted queue entry, for example, when the entry
  is issued. A corruption that never reaches an output does not change the
  block's behaviour.
* The inputs. They are common to both copies; a fault in a neighbour that
  sends both copies the same wrong value is the neighbour's to detect. A
  fault in the shadow's input delay line makes the shadow diverge and is
  detected like a fault of the shadow.

Comparator registers, all in ``nh_cp_lscmp``:

* the shadow's input delay line (2 stages of every input bit, control lines
  reset) and the stretched shadow reset (2 flops, set by the reset);
* the main copy's output delay line (2 stages of every compared bit; the
  control bits reset, the payloads loaded with their valid);
* the compare enable (2 flops, cleared by the reset): high from cycle
  t0+2 on, where t0 is the first cycle with ``rst`` low; the delay line
  then presents the main copy's outputs of cycle t0 and the shadow is in
  its first cycle out of reset;
* the compare stage: one mismatch flag per group (``mm_reg``, reset) and the
  main copy's ``cp_job_id`` of the compared cycle (``mm_job_reg``, loaded
  with a mismatch); the compare of a group is one stage of XOR, valid
  qualification and OR tree from registers to ``mm_reg``;
* the event stage: the run flag (``run_reg``, a mismatch in the previous
  cycle), the event valid and its job and info registers;
* the self-test: the pending flag and the group of an armed injection and
  the ``ls_inj_done`` register.

A mismatch of any group in one cycle raises one LOCKSTEP event when the
previous cycle had no mismatch: one event per run of consecutive
mismatching cycles, so copies that have diverged for good raise one event,
not one per cycle. Event port of the comparator (the fault manager's port
``FP_LOCKSTEP``, :doc:`../interfaces`, "Fault event ports"):

============ ==========================================================
Field        Value
============ ==========================================================
flt_src      ``NH_FLT_LOCKSTEP`` (17)
flt_job      the main copy's ``cp_job_id`` in the compared cycle (the
             running or last job, as the command processor's job events)
flt_info     bits 2:0: the first differing group, the lowest group code
             whose compare failed in the run's first cycle
             (``NH_LS_INFO_GRP_LSB``); bits 12:8: the mask of every group
             whose compare failed in that cycle, bit g for group g
             (``NH_LS_INFO_MASK_LSB``); the other bits 0
============ ==========================================================

Detection latency, counted from cycle t, the cycle in which an output of
the main copy (or of the shadow's reproduction of it, two cycles later)
differs:

=========== ===============================================================
Cycle       Action
=========== ===============================================================
t           the main copy's output register holds the value
t+2         the delay line presents it; the shadow's output register holds
            its value; the compare runs (combinational, one stage)
t+3         ``mm_reg`` of the group set
t+4         the comparator's ``flt_valid`` (fault manager port)
t+7         FLT_STATUS bit 17, counter and capture updated; ``flt_abort``
            and ``flt_fatal`` (at the default severity fatal)
t+8         ``fault_fatal``; ``irq_fault`` when FLT_MASK bit 17 and
            IRQ_MASK bit 1 are set
=========== ===============================================================

So a mismatch reaches the fault event port 4 cycles and ``fault_fatal`` 8
cycles after the differing output. At the default severity (fatal) the
command processor then drains the engines and stops (see "Abort
sequence", ``flt_fatal``); both copies receive ``flt_fatal``, the shadow
two cycles later.

Self-test injection. ``ls_inj_arm`` (a pulse, LS_INJ bit 0 of
:doc:`../registers`) with ``ls_inj_grp`` (3 bits, LS_INJ bits 10:8) inverts
the self-test bit of the group (table above) on the shadow's side of one
compare; the shadow itself, the main copy and the block's outputs are not
touched. The comparator registers the arm and the group; in the first cycle
after the arm in which the compare runs, the compare sees the inverted
bit, and ``ls_inj_done`` pulses in the next cycle (it clears the LS_INJ arm
bit). Timing from the arm pulse in cycle a: inverted compare in a+1,
``ls_inj_done`` and ``mm_reg`` in a+2, the event in a+3 (as a mismatch
whose differing output is in cycle a-1). The self-test bits are control
bits, compared in every cycle, so every injection of a group 0..4 gives a
mismatch of exactly that group (unless a real mismatch of the previous
cycle merges it into its run). A group code 5..7 inverts nothing: the arm
is taken and ``ls_inj_done`` pulses, and no event is raised. A second arm
while one is pending merges with it (the later group is taken).
The self-test sequence for software is in :doc:`../registers`
("Lockstep comparator self-test").

Area. The shadow has the cells of the main copy; the comparator adds the
delay lines (two registers per input bit and per compared output bit) and
the compare trees (:doc:`../synthesis`, blocks ``cmdproc`` and
``cp_lscmp``). In the smallcell layout the two copies are one unit laid out
once and the comparator is a unit of its own.

Neighbour assumptions
---------------------

* DMA: delivers every R beat and the B response of a ``cp_rd`` or ``cp_wr``
  request that it issued on AXI, also while ``abort_req`` is high, and
  holds ``quiesced`` low until they are delivered; a request it accepted
  but had not issued may be dropped at the abort (see DRAIN).
* Fault manager: ``flt_abort`` within 6 cycles of the event (boundary
  window).
* Engines: a command accepted before ``abort_req`` rose is dropped by the
  engine during the abort; no command is offered while ``abort_req`` is
  high.

Watchdog progress
-----------------

The CTRL engine's watchdog needs a progress pulse of the command processor
(:doc:`fault`, "Watchdogs"): the output ``cp_progress``, a registered
pulse for a command in the issue stage, a retirement, or a fetched
descriptor written into the queue. The top level connects it to the fault
manager's CTRL progress input.

Storage and area
----------------

The unit's flops are dominated by the queue: 16 entries of 528 bits. Each
entry is a register on its own gated clock (``nh_clock_gate``, enabled by
the entry's write select), so the 8,448 bits need no hold multiplexer; the
staging slots of the fetch (one per AXI beat of a descriptor) and the
scheduler's per-entry attributes are built the same way. The clock gates
are the common cell's latch-and-AND model; a technology's integrated
clock-gating cell replaces it in implementation (:doc:`../integration`,
"RAMs"). The queue has one read port, an AND-OR select of the entry named
by a one-hot register of the issue stage (a binary select let synthesis
build a much larger multiplexer), and the engine ports share the one offer
register instead of holding a 512-bit descriptor register each. With the
parameters of its smallcell instance (``make syn-block-cmdproc``,
flattened; ``ENG_PRESENT`` 9'h1FF, every engine present) the unit has
38,729 cells (see :doc:`../synthesis` for the run).

The offer register keeps a hold multiplexer: its load enable depends on
``cmd_ready`` and on the parity check of the same cycle, which as a clock
gate enable would reach the gate's latch after it opens and borrow time.
The enables of the gated registers above come from registers of the write
stage, the fetch and the scheduler.

Verification
------------

Concurrent assertions are in the checker ``nh_cmdproc_chk`` (engine
valid/payload stability, no request on any port while ``abort_req`` is high,
read and write stability, one read and one write outstanding, 4 KiB and
alignment of requests, record length, ``abort_req`` falls only after every
present engine was quiesced and with no own transaction outstanding, fault
sources, one-hot pick, picks and completions only of valid entries, writes
only to free entries, exclusive local completion ports, no ring 1 JOB_BEGIN
picked while ``hold_r1``, a requeue only with no job active and no entry
picked, at most one ``cmd_valid`` at a time, no entry with a static error
status waits and no pick of one decrements a semaphore, the head of a wait
that can never be satisfied is failed only while it waits, after a full
queue with nothing in flight, no own read or write and no abort for
``DL_CYCLES`` cycles, never beside a command in the issue stage, and then
completes with DESC_ERR and a DESC event, and no other entry completes
without a pick). Covers: abort, ``cp_irq_done``, two completions in one
cycle, picks in consecutive cycles, requeue, a wait that can never be
satisfied. The unit test bench in
``dv/tests/unit/cmdproc`` (both configurations, :doc:`../testplan_units`) and
the top-level tests exercise the unit; the bench checks the issue rate
(``test_cp_issue_rate``, see "Issue pipeline and latency"). ``make lint``
checks the unit inside the two shipped configurations (AXI_DATA_W 64 and 256,
ENG_PRESENT ``9'h13F``); no target lints the other legal widths (128, 512) or
other ENG_PRESENT values. The block synthesis of the flow includes the unit on
its own (:doc:`../synthesis`).

The lockstep comparator has the checker ``nh_cp_lscmp_chk``, bound to every
``nh_cp_lscmp`` by ``nh_cp_lockstep_binds.sv``: an event only in the first
cycle of a run of mismatches (``a_event_first_of_run``), with source
LOCKSTEP, a nonzero group mask of the five groups, the lowest set bit of
that mask as the first group and every other info bit zero
(``a_event_info``); no mismatch flag while the compare is not enabled
(``a_no_mm_before_enable``); ``ls_inj_done`` only for a pending arm
(``a_done_pending``) and, for a group 0..4, with that group's mismatch flag
in the same cycle (``a_inj_mismatch``); and, because a simulation has no
hardware faults, no mismatch flag other than that of an injection
(``a_copies_agree``, so every test that runs the pair checks that the two
copies agree in every compared bit in every cycle; a test that corrupts one
copy on purpose disables it with the plusarg ``+nh_ls_fault_test``).
Covers: an injection of each group, an event. ``test_lockstep_selftest``
drives the self-test of every group (log, abort and fatal severity, inside
and outside a job, masked) and checks the detection latency above from the
arm pulse; ``test_lockstep_traffic`` runs random jobs of several engines
with aborts, deadlines, DMA errors and resets and requires that no LOCKSTEP
event is ever raised; ``test_lockstep_upset`` inverts the register behind
``cp_busy`` of either copy for one cycle (with ``+nh_ls_fault_test``) and
checks one STATUS event in t+4 and ``fault_fatal`` in t+8
(:doc:`../testplan`). No test corrupts a copy's internal state that reaches
an output only later, nor an output of the ENG, RD, WR or FLT groups.
Every top-level test builds the pair (both
configurations set ``CP_LOCKSTEP`` 1) with ``a_copies_agree`` on; with the
lockstep change, test_single_job, test_many_jobs, test_abort_sw,
test_deadline, test_fault_mgr, test_fault_severity, test_fault_sev_sources
and test_regs passed on the smallcell, and test_reg_map (typed on the
previous register map) failed only on the changed register map (FLT_SEV1
reset, LS_INJ at 0x290). With test_reg_map typed on this map, it,
test_lockstep_selftest, test_lockstep_traffic and test_lockstep_upset
passed on the smallcell, and so did 42 other top-level tests of the command
processor, fault, abort, register and vector areas and the command
processor's unit bench (14 tests, smallcell); on the macrocell
test_lockstep_selftest, test_lockstep_traffic, test_lockstep_upset and
test_regs passed.
