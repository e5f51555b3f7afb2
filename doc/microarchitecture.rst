Microarchitecture
=================

This document describes how the units of Aboyne-SM divide the work and what
each boundary between them promises. The boundaries are SystemVerilog
interfaces in ``rtl/if``, and every shared type and size is in
``rtl/common/aby_pkg.sv``. Both builds come from the same RTL. The small build
has 16 lanes, so every datapath carries ``LANES`` words per cycle and a warp
instruction moves through a unit as ``BEATS`` = 32 / ``LANES`` beats, beat 0
holding threads 0 to ``LANES`` - 1.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - unit
     - work
   * - F1, F2, D
     - ``aby_fetch``
     - instruction cache, decode into ``uop_t``, two-entry buffer per warp with one static guess behind a control instruction
   * - I
     - ``aby_sched``
     - warp selection, scoreboard, active mask from SIMT control, sequence number
   * - R1
     - ``aby_rfc``
     - RFC tag match for the sources against the warp's slot, registered as a hit entry or a miss per source
   * - R2
     - ``aby_rfc``
     - RFC data read by the registered entry, R-stage write-queue pushes, DEAD hints, removal of a global load's destination entry, hand-over to the collectors
   * - C
     - ``aby_mrf``
     - collectors, bank arbitration, MRF reads, in-order dispatch per warp into a dispatch flop per unit
   * - X
     - ``aby_alu``, ``aby_fpu``, ``aby_div``, ``aby_lsu``
     - execution, one beat per cycle; control outcomes leave the integer lanes' first stage
   * - W
     - ``aby_rfc``
     - destination match against current tags, RFC or MRF write, completion to the scheduler

Register numbering
------------------

Inside the core a warp register is a 6-bit number (``reg_t``). Integer
register xi is number i and FP register fj is number NX + j, where NX is the
kernel's integer register count. Number 0 is the hidden register that holds
each thread's packed index (x in bits 9:0, y in 19:10, z in 25:20), since x0
is never stored. The decoder maps architectural registers to these numbers,
so the scheduler, the register path and the units see only warp register
numbers. ``rd_fp`` tells the testbench which file the destination belongs
to. A source that the instruction does not read (x0 included) has its enable
low and is delivered to the unit as zero.

Boundaries
----------

Unless a boundary says otherwise, a transfer happens in a cycle in which both
``valid`` and ``ready`` are high, ``valid`` never waits for ``ready``, and a
source holds its payload stable while ``valid`` is high and ``ready`` low.
Pulses (signals without ``ready``) are taken in the cycle they are high.

Context (``aby_ctx_if``)
  The control unit holds the parameters of the running kernel (``kparam``),
  the CTA of each warp slot, each warp's number within its CTA, each CTA
  slot's index and shared-memory base, the run-time configuration (active
  limit, RFC bypass) and the halt request. ``kernel_start`` pulses once before
  the first CTA of a kernel, after the previous kernel is done; the caches
  invalidate on it. ``kill_valid`` pulses with a CTA slot when a fault kills
  that CTA, and ``warp_killed`` rises for its warps in the same cycle and
  stays high until their slots are freed. Results of killed warps are
  discarded where they arrive. Every output of this interface, of
  ``aby_launch_if`` and of the hidden-register write leaves the control unit
  from a flop. ``warp_killed`` and the hidden write's valid and data are
  registered from the values of the next cycle, so their timing is that of
  the logic they replace.
  ``l1_writes_pending`` is high from the cycle after the L1 accepts a store
  or an atomic until the write queue and every atomic slot are empty, and
  ``icache_idle`` while the instruction cache has no fill outstanding. A
  kernel starts only when both allow it.

Launch (``aby_launch_if``)
  ``valid`` pulses once per warp with its slot, CTA slot, start PC and
  initial mask (active and live). The control unit writes the warp's hidden
  register through its write port into the MRF write queue before the
  launch pulse, and only launches into a slot that the scheduler has
  reported free. The MRF clears the written bits of a launched warp except
  that of the hidden register. ``done_valid`` pulses when a warp has ended (exit or kill)
  and has no instruction in flight and no write-queue entry. The slot is then
  free.

Instruction buffer (``aby_ibuf_if``)
  ``head[w]`` is the oldest buffered instruction of warp w, valid when
  ``head_valid[w]``. Both come from registers. The scheduler's pop leaves
  from a flop in the cycle after the pick and removes the head in the cycle
  it arrives, and the next buffered instruction may be presented in the
  cycle after that. A picked head therefore stays in view for one cycle after
  its pick, and the scheduler does not pick that warp again in that cycle.
  ``active`` marks the warps
  of the active pool, the only warps that fetch works for. Fetch picks from
  last cycle's ``active`` and ``warp_valid`` and drops a pick whose warp has
  left either since. Fetch follows the
  sequential path up to a control instruction (``is_ctrl``). Behind it, fetch
  brings exactly one instruction, the static guess, into the warp's second
  entry and stops. The guess is the target of a JAL or of a backward
  conditional branch, fetched as soon as decode has the control instruction,
  and the fall-through for everything else (forward branches, JALR, SSY,
  SYNC, PRED, BAR, EXIT). Once the control instruction has been popped, the
  guess stays out of the head (``head_valid[w]`` low, ``head[w]`` already
  holding it) until the warp's redirect arrives. A redirect whose PC equals
  the held guess keeps it, and ``head_valid[w]`` is high in the next cycle
  with the guess at the head, so the scheduler can issue it in the cycle
  after the resolve.
  Any other redirect, including one that arrives before the guess is in the
  buffer, drops the warp's buffer and its fetches in flight in the cycle it is
  seen, and fetch continues at the redirect PC. That refill request goes ahead
  of every ordinary request of its I-cache bank, so with an I-cache hit the
  new head is valid four cycles after the redirect. For example, at the
  bottom of a loop ``BNE x5, x0, -40`` is guessed taken and the loop's first
  instruction sits behind it. When the lanes agree and loop again, that
  instruction is at the head in the cycle after the resolve. When the loop
  ends, the buffer is refilled from the fall-through. A kept guess that is
  itself a control instruction starts the next wait at once. An
  instruction that cannot be executed (an illegal encoding, a register beyond
  the allocation, or a word from a fill that returned an error) is presented
  with ``illegal`` set, its PC, and every other field zero. The L1 records
  the fill error itself as a bus fault when the fill's last beat arrives,
  before any warp can run a word of the line, so the fault record holds the
  bus error and the later illegal-instruction faults only add to the count.

Issue (``aby_issue_if``)
  Up to ``ISSUE_W`` instructions a cycle. In the large build slot 0 carries
  instructions for the integer lanes, the divider and the load-store unit,
  and slot 1 carries FP lane instructions, never from the same warp in one
  cycle. The small build has slot 0 only. ``ready`` does not depend on
  ``valid``. ``issue_t`` carries the decoded instruction, warp, sequence
  number (a per-warp count of issued instructions, modulo 256), the active
  mask and the warp's RFC slot.

Operands (``aby_operand_if``)
  The instruction after the R stage, with a hit bit per source and the
  RFC data of each hit (32 threads). ``ready`` comes from the MRF's flops and
  depends neither on ``valid`` nor on the offered instruction.

Execute (``aby_exec_if``)
  One beat of an instruction with its three operands for the beat's lanes,
  driven from the MRF's dispatch flops. A unit accepts the beats of one instruction in order, beat 0 first.
  Instructions of one warp reach the units in issue order. Operands are
  used as follows: a branch compares ``a`` with ``b``, JALR adds ``imm`` to
  ``a``, loads, stores and FLW/FSW add ``imm`` to ``a``, AMOs use ``a`` as the
  address, ``b`` as the source and ``c`` as the AMOCAS compare value, a CSR
  instruction names the CSR in ``imm[11:0]`` and, in its immediate form
  (``use_imm``), carries the 5-bit value in ``imm[16:12]``. GETID takes its
  selector from ``imm[3:0]``. An FP lane beat takes four cycles from
  acceptance to write-back, or longer when write-back is held or an SFU beat
  ahead of it is not yet done. The divider holds one instruction at a time.
  It sends the warp of its instruction on ``fcsr.frm_warp`` from a register
  and reads that warp's per-thread rounding modes from the FP unit's register
  two cycles after beat 0 is accepted, so an FDIV or FSQRT spends one more
  cycle before its first pass. Its results leave from an output register
  loaded a cycle after the last pass, and the FP flags of each beat reach the
  FP unit's fcsr a cycle after the beat is written back. The FP port's
  ``ready`` comes from its own flops and does not depend on the offered
  beat. It is high while the special-function unit has room for another beat
  (it holds four) and the FP lanes' skid register is empty, so SFU beats are
  taken back to back and a lane beat can follow an SFU beat at once. A lane
  beat taken behind SFU beats waits in the skid register, with the lane
  stages stalled behind it, until those SFU results have moved to the output
  stage, so FP results leave in the order their beats came in.

Write-back (``aby_wb_if``)
  One beat of a result, or the completion of an instruction without a result
  through this path. ``wr_en`` says the beat carries register data for
  ``rd``. ``rd_en`` with ``last`` says the scoreboard entry of ``rd`` is to
  be cleared. ``last`` marks the final beat and completes the instruction.
  Every issued instruction completes exactly once, on exactly one write-back
  port: integer and control instructions and DEAD on the integer port, FP
  lane and SFU instructions and fcsr accesses on the FP port, integer and FP
  division and square root on the divider port, and every memory instruction
  on the load-store port. A global load or atomic completes with ``wr_en``
  low after all of its data has been accepted by the MRF write queue. The
  exception is a global load whose result the load-store unit holds (see
  Global pipeline and return). Its data comes on the load-store port in
  ``BEATS`` beats with ``global_load`` set, and its last beat completes it.
  ``global_load`` is low on every other port, and the RFC gives the MRF
  writes of such data the cause ``MRFWR_LOAD``.
  Write-back ports are 0 integer, 1 FP, 2 divider and 3 load-store, and
  ``done`` uses the same numbering. A unit holds its result while ``ready``
  is low. The integer and FP lanes keep one more beat in a skid register
  behind a held result, so their ``exec.ready`` comes from flops and does not
  follow ``wb.ready`` in the same cycle. The RFC takes each port into a
  three-place buffer whose ``ready`` is its own fill state, so a result
  reaches W one cycle after its handshake at the earliest. A load-store
  completion that the address check reported long carries ``long_done``, and
  the RFC hands it back as ``retire_long`` with its warp (``retire_warp``) in
  the cycle ``done`` reports it, which is when the load-store unit raises
  ``done_long`` toward the scheduler. A divergent JALR writes its link value only for the lanes that
  jump (``mask`` narrowed to them), and its result never allocates an RFC
  entry on a miss (``fma_acc`` set), because the group is known only after
  the last beat.

Completion (``aby_done_if``)
  One entry per write-back port, valid from a register in the cycle after
  the final beat of an instruction is taken at W. The scheduler clears the scoreboard bit of ``rd``
  when ``rd_en`` is set and counts the instruction as finished.

MRF write queue (``aby_mrfwr_if``)
  One beat of a write to warp register ``rd`` with a lane mask. Writes of one
  warp register reach the banks in the order they were accepted, across all
  ports in the order rfc0, rfc1, lsu, ctrl within a cycle. Writes of
  different registers may pass each other. Reads of a register with a
  queued write wait for it. The two RFC ports push on credits. Their
  ``ready`` is a register of the queue, and a ``ready`` in one cycle lets the
  RFC raise ``valid`` in the next, which the queue then always takes (port 1
  has a credit only when port 0 has one). The queue gives a credit only when
  the entries left after the cycle, less the credits already given, cover
  it. The load-store port is ready when an entry is free beyond the credits
  given and the RFC pushes of the cycle, and the control port when two are,
  so these readies do not depend on their own ``valid``. A producer enqueues
  every beat of a register write, beat 0 included, and writes from the
  control unit always fill the whole row. On the two RFC ports ``data`` comes
  one cycle after ``valid``, and the queue retires such an entry at the
  earliest in the cycle its data arrives, taking the data from the port.

Slots (``aby_slot_if``)
  The scheduler gives RFC slot s to warp w with ``assign_valid``. A flush of
  a slot writes back its dirty live entries (``flush_drop`` low) or drops
  them (``flush_drop`` high, for a killed warp), frees the slot and pulses
  ``flush_done``. The scheduler only flushes a slot whose warp has no
  short-latency work in flight (see the scheduler section). ``flush_ready``
  is low while a flush runs, and for a write-back flush also while the
  slot holds an entry whose later beats are still to come, which only a
  held global load in the small build can leave.

SIMT control (``aby_simt_if``, ``aby_branch_if``, ``aby_redirect_if``)
  The integer lanes send every control instruction (branches, JAL, JALR, SSY,
  SYNC, PRED, BAR, EXIT) to SIMT control with its per-lane outcome, one beat
  at a time. SIMT control updates the masks and the stack, sends the next PC
  to fetch, and pulses ``resolve`` to the scheduler, which issues nothing
  more from a warp between a control instruction's issue and its resolve.
  The integer lanes resolve each beat of a control instruction in their first
  stage and send it on ``branch`` from the stage 1 registers in the cycle
  after the beat is accepted, at least a cycle before its write-back, with
  ``taken`` limited to the active lanes (always set for JAL, ``rs1`` non-zero
  for PRED) and ``target`` holding each active lane's JALR target or pc + imm
  for the others. The link register of a
  JAL or JALR is still written back by the integer lanes at W, and the
  scoreboard keeps a reader of it waiting until then. SIMT control gathers
  the beats in one cycle and resolves the outcome in the next, so
  ``redirect`` and ``resolve`` come two cycles after the last beat on
  ``branch`` when no older outcome is queued (an outcome that finds the queue
  empty skips it). A BAR sends its redirect
  when it arrives and resolves when the barrier releases, and ``bar_wait`` is
  high while the warp waits. A CTA's live-warp count starts at the kernel's
  warps per CTA, so a BAR cannot release before the last warp is launched.
  An EXIT that ends the warp gives only ``exit_valid``, and a stack overflow
  gives only the fault. ``active_mask[w]`` is the mask that the next
  instruction of w issues with. A CSR instruction issues only when its warp
  has nothing in flight, because the FP unit reads and writes ``fcsr`` when
  the instruction's beat is accepted. After a FENCE the warp issues nothing
  until every load-store instruction of it has completed.

Load-store to scheduler (``aby_lsu_sched_if``)
  ``check_valid`` pulses once per memory instruction, FENCE included, when
  every lane has passed the address checks, or with ``check_fault`` when one
  has failed. It comes exactly ``LSU_CHECK_LATENCY`` cycles after the unit
  accepts the instruction's last beat. Until then the scheduler issues no
  memory or control instruction of the warp. Integer, FP, SFU and divide
  instructions may issue behind it. If the check faults, their results
  belong to a killed CTA and are not compared.
  ``check_long`` says that the instruction will complete without writing a
  register through write-back (a global load or atomic, a FENCE, a store or a
  faulting access). Such an instruction has read its operands and will not
  touch the warp's RFC slot again, with one exception. A held global load
  writes its data through the load-store port at W, where it is matched
  against the slot owners and the flush state of its own cycle like any
  result, so no flush or slot assignment waits for it. ``done_long`` pulses
  with ``done_long_warp`` once for each load-store completion of those
  instructions, in the cycle after the completion's last write-back
  handshake. Write-back reports the completion on ``done`` in the handshake
  cycle or later, so ``done_long`` is at most one cycle behind ``done`` and
  may be ahead of it. ``mark_valid`` marks a destination register
  long-latency, because the L1 reported a miss for part of its load or
  atomic. It comes one cycle after the L1's miss report. Every signal of
  this interface leaves the load-store unit from a flop.

Data memory (``aby_dmem_if``)
  One request per 128-byte line: kind, operation, warp, a tag of the
  load-store unit's choice, the line, the lanes in it with their byte offsets
  and their store data (``req_data2`` is the swap value of AMOCAS). Load and
  atomic data returns with the tag, the lanes and the data aligned to each
  lane's word. ``miss_valid`` reports a tag whose request missed, in the cycle
  after the L1 takes the request from its intake. A store request completes
  on acceptance, a fence request returns a response with no lanes when it is
  done.

Instruction fill (``aby_ifill_if``)
  One line request at a time, answered by the line's four 256-bit beats in
  order (``resp_beat`` 0 to 3, ``resp_last`` with beat 3). There is no
  ``ready`` on the response. The request leaves fetch a cycle after its fill
  entry is made, and each beat reaches fetch a cycle after the L1 takes it
  from R.

Faults (``aby_fault_if``)
  A pulse with cause, PC, lowest faulting lane and warp. The control unit
  records the first fault, counts the rest and kills the CTA. The L1 sends
  its bus faults a cycle after the B response or the fill beat that carries
  the error.

Counters (``aby_count_if``)
  Event counts, summed into 64-bit counters. Most units report the events of
  the current cycle, and the L1 reports its hits and misses a cycle later.
  The MRF registers its read, write and bank-conflict events and then their
  sums, and reports them two cycles after the arbitration that made them, so
  that the adders stay off the arbitration path and the port leaves a flop,
  and the RFC reports its hits, misses and elided writes one cycle after
  they happen. The scheduler also reports its issue, idle, demotion and FMA
  events one cycle late. The last write of a kernel still reaches its
  counter at least a cycle before the kernel's done status can be read. The
  scheduler reports FMA-family instructions accepted at its issue port, and
  the load-store unit reports each shared-memory pass that
  leaves threads for a later pass.

Debug (``aby_debug_if``)
  ``halted`` is high once a requested halt has drained. The control unit
  selects a warp, register and lane, and reads the PC, masks and register
  value. Fetch and SIMT control register the PC and masks of the selected
  warp, so they follow a new selection by one cycle. ``rd_req`` is a one-cycle pulse answered by one ``rd_valid``
  pulse.

Warp scheduler
--------------

``aby_sched`` keeps every warp slot in one of four states: free, pending,
active or exiting. Fetch works only for active warps, and only active warps
are scanned for issue. Each issue slot has a greedy-then-oldest picker: it
keeps taking the warp it issued last while that warp is ready, and otherwise
takes the oldest ready warp by launch order. A warp is ready when its buffer
head is valid, its sources and destination are free in the scoreboard, it has
no unresolved control instruction, and it is not behind a CSR access or a
FENCE. Behind a memory instruction whose address check has not returned, the
head must also be an integer, FP or divide instruction (see Issue behind an
address check), and memory-bound work must have room under its limit (see
Memory-bound work).

Issue timing
~~~~~~~~~~~~

Every picker works on this cycle's ready bits, so a warp can issue in the
cycle its head arrives from fetch, and in the cycle after SIMT control
resolves its control instruction (``ctrl_pending`` clears then, and fetch
raises ``head_valid`` in the same cycle when its static guess was right). The
path from the buffer heads to the scoreboard is kept short by its structure
rather than by a pipeline stage:

* Each warp's ready bit is the scoreboard check of its own head (a decoded
  register ANDed with the busy row and OR-reduced), ANDed with flops. The
  check block (the head's unit and ``is_ctrl`` against ``check_pending`` and
  the count behind it) is formed beside the scoreboard check and joins it
  at that AND.
* The oldest and overdue pickers are age-matrix reductions, and the greedy
  warp is held as a one-hot, so its check is an AND-OR as well.
* A slot's grant is a one-hot vector. The scoreboard sets a warp's
  destination bit from that warp's own decoded head, gated by the warp's
  grant bit, so no picked instruction is muxed on the way to ``busy``.
* The picked instruction, warp number and slot for the issue register are
  one OR reduction per bit over the grant, and every lowest-first pick and
  one-hot encode in the scheduler is a prefix OR or an OR reduction.

Written as a loop that ORs each warp's head into an accumulator, the pick
select became a chain of 48 gates, because the synthesis script maps without
restructuring. With the chains gone the worst path runs from ``ibuf.head``
through the register decode, the age reduction and the grant into ``busy``.

The pickers take the other slot's output register as it stands, which keeps
``issue.ready`` out of their request vectors. Only the greedy check and the
final enable of each slot see ``issue.ready``.

Every output of the scheduler toward another unit leaves from a flop. The
buffer pop is the pick registered, so a warp that issues in cycle c cannot
issue again in c + 1, when fetch still shows the instruction it just
issued. Another ready warp takes the slot in c + 1, so a slot still issues
every cycle when two warps are ready. That stand-in pick does not replace
the greedy warp, which goes on in c + 2 if it is still ready. ``ibuf.active`` and
``dbg.halted`` are registered from the next pool and halt states and keep
their timing. The table below gives the latencies at the scheduler's
boundaries.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - cycles
   * - pick
     - ``issue.valid`` and ``ibuf.pop_valid``
     - 1
   * - pick
     - next pick of the same warp
     - 2 or more
   * - load-store write-back handshake
     - ``done_long``
     - 1
   * - L1 ``miss_valid``
     - ``mark_valid``
     - 1
   * - scheduler event
     - its counter input (``aby_count_if``)
     - 1
   * - last accepted beat
     - ``check_valid`` (``LSU_CHECK_LATENCY``)
     - 2, unchanged

Issue behind an address check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A memory instruction other than FENCE (which stops the warp until it
completes) sets its warp's ``check_pending`` when it is picked, and
the bit clears in the cycle after its ``check_valid``. While it is set the
warp can issue up to ``BEHIND_LIMIT`` (2) further instructions, and none of
them may be for the load-store unit (loads, stores, atomics, FENCE) or a
control instruction. A CSR access waits anyway, because it needs the warp to
have nothing in flight. An illegal head also waits for the check, so that a
memory fault is reported ahead of a younger illegal instruction. At most one
memory instruction of a warp is unchecked at a time.

The limit is there because the load-store unit can refuse M for hundreds of
cycles (a full global queue behind histogram atomics, for example), and the
MRF dispatches a warp in issue order. Every younger instruction of the warp
then waits in a holder, and an FMA that reads an accumulator from the MRF
holds a collector all that time. Without a limit one warp could take all
four collectors and stop the FP slot of every other warp. With it a warp
takes at most two holders besides M's. Across warps the memory-bound limit
below keeps the total within three.

If the check faults, the instructions issued behind it are discarded with
the rest of the killed CTA's work. The kill reaches the units through
``warp_killed``, which rises two cycles after the fault at the earliest and
one cycle later for each lower-numbered CTA whose kill is pending at the
same time. That is too late for the fastest younger result. Taking cycle c
as the check cycle, the worst case runs as follows.

.. list-table::
   :header-rows: 1

   * - cycle
     - memory instruction M
     - younger integer instruction Y of the same warp
   * - c - 2
     - last beat taken by the load-store unit
     - loaded into the integer lanes' dispatch flops at the earliest, because the MRF dispatches a warp in issue order
   * - c - 1
     - K stage
     - first beat taken by the integer lanes at the earliest
   * - c
     - ``check_valid`` with ``check_fault``, fault port driven
     - stage 1. A younger instruction can still be picked in this cycle.
   * - c + 1
     - ``stopped`` and ``discard`` set, nothing more issues
     - stage 2, on write-back, while ``warp_killed`` is still low
   * - c + 2
     - ``warp_killed`` high at the earliest
     -

FP lane results come at c + 3 at the earliest, and SFU and divider results
later. So the scheduler drives ``slot.discard``, which is its ``stopped``
vector. It is set in the cycle after a faulting check (or after an illegal
instruction is reported) and stays set until the warp slot is launched
again. The RFC's W stage treats a warp as killed when either
``warp_killed`` or ``discard`` is set, and from c + 1 on no result of the
warp is written to the RFC, allocates an entry, pushes a victim or goes to
the MRF write queue. The completion still reaches the scheduler, so the
warp drains and its CTA is freed as before. ``aby_sched_discard_checker``
asserts both halves: no result issued behind a memory instruction reaches
write-back up to that instruction's check, and every result behind a
faulted one meets ``discard`` or ``warp_killed``.

A discarded instruction still leaves the traces below. None of them is
visible as a register or memory value, and the testbench counts the same
events at the same ports.

.. list-table::
   :header-rows: 1

   * - state
     - effect of a discarded instruction
   * - issue-slot and FMA-issue counters
     - counted when it leaves the issue port, like any issued instruction
   * - RFC hit and miss, MRF read and bank-conflict counters
     - counted at R and in the banks as usual
   * - RFC and MRF contents
     - no write of its result. Its R-stage actions (DEAD bits, a partial entry pushed to the write queue) act on the killed warp's slot, which is dropped, and a push carries an older value.
   * - elided-write counter
     - a DEAD hint it carries can let a later eviction count as elided, within the bound of one per register named by an issued DEAD
   * - ``fflags``
     - an FP result arriving after c + 2 may OR its flags into its threads' ``fflags``, as any result of a killed warp does. No instruction of the warp runs again and the next launch clears them.
   * - SIMT state
     - none, because control instructions do not issue behind the check

The reference model steps no instruction behind its warp's fault, so the
monitor does not compare these instructions. How many of them issued
depends on timing, which is why the interface document gives the counters
of a faulted kernel as a range. The testbench's own counts come from the
same ports as the counters and stay exact.

Memory-bound work
~~~~~~~~~~~~~~~~~

An instruction is memory-bound from its pick until the address check of the
memory instruction it depends on for dispatch. That is a memory instruction
(FENCE included) until its own check, and an instruction picked behind an
unchecked memory instruction until that check. Memory-bound work can wait
for the load-store unit in the issue register, in R1, in R2 and in a
collector, so the scheduler counts it in ``mem_count`` and keeps at most
``MEM_BOUND_LIMIT`` (3, one less than the collectors) in flight. A warp whose
head is a memory instruction, or whose ``check_pending`` is set, is ready only
while ``mem_count`` plus its pick stays within the limit. In the large build a
pick for the FP slot needs room for two, so that both slots can pick in one
cycle without passing the limit.

The MRF gives every memory instruction a collector (see Collectors), and an
instruction behind it finds an older collector of its warp and takes one too.
So memory-bound work never holds a dispatch register, at most three
collectors hold it, and the fourth collector and the dispatch registers are
always left to other work. An instruction in R2 then waits only for work that
is reading its operands or waiting for an integer, FP or divide unit.

Each lane registers whether its pick was memory-bound (``mem_picked_q``, an
OR reduction over the grant, like the fields of the issue register), and
``mem_count`` adds those bits a cycle later. A ``check_valid`` for a warp whose
memory instruction is open (``mem_open``, set at the pick and cleared at the
check) takes off one for the instruction and ``behind`` for the work picked
behind it. A pick in the cycle of its warp's check is not counted, because
the check releases the instruction it would wait for. The ready term compares
``mem_count`` plus ``mem_picked_q`` with a constant, so it uses flops only and
joins the check block beside the scoreboard. Room freed by a check is seen
from the cycle after the check. ``aby_sched_checker`` sums its own counts of unchecked memory
instructions and work behind them over the warps and asserts that the sum
never passes the limit and equals ``mem_count``.

For example, in the case ``atomic_fp_issue`` of the small build four warps
stream AMOADDs that fill the global queue and a fifth has a shared FLW with
FMAs behind it, so the load-store unit refuses memory instructions for about
200 cycles at a time. Without the limit the refused AMOs, the FLW and the work
behind them filled all four collectors (or the one dispatch register), and FP
issue stopped for 416 cycles. With it the three FP warps keep a collector and
the longest FP stall is 28 cycles.

A warp held back by the limit is not ready in the sense of the issue bound,
like a warp whose unit cannot accept. The count falls at every check, and the
load-store unit drains through the L1 and the write queue without waiting for
issue, so room always comes back. The held warp's ``since_issue`` keeps
running, so once room is there it is overdue and goes ahead of the greedy and
oldest picks. A barrier waiter holds no count, because BAR cannot issue while
a check is pending. A demoting warp is flushed only when it has no
short-latency work in flight, and memory-bound work counts as short until its
check, so the flush comes after the release. A killed warp's memory
instructions still reach Q, whose ``check_valid`` releases them, and work
behind a faulting check is released at that check and discarded at W.

The limit costs issue when memory instructions are frequent, because a memory
instruction holds its place for about eight cycles from its pick to its check
even when the load-store unit takes it at once.

Demotion and promotion
~~~~~~~~~~~~~~~~~~~~~~

A warp is demoted when its head waits on a register marked long-latency or
on a FENCE. Demotion waits until the warp has no short-latency work in
flight, then flushes the warp's RFC slot and moves the warp to pending.

A warp that waits at a barrier keeps its place and its RFC slot, because it
usually runs again within a few hundred cycles and its live values would
otherwise cross two flushes. It leaves only when a pending warp that could be
promoted (it waits on no long-latency register, barrier or FENCE) finds the
pool full. We then demote one barrier waiter for each such warp that no
demotion under way already covers, longest active first, one start a cycle.
The buffer plays no part: a pending warp is not fetched for, so its buffer
is usually empty, and a rule that waited for a ready pending warp would hang
a CTA larger than the active limit at its first barrier. The pending warps
are counted from the previous cycle's promotion requests, less the warp
promoted in that cycle, which keeps the count off the scoreboard path. A warp
whose barrier releases while it is pending is promoted like any other.
``ibuf.active`` is the registered pool state, so a promoted warp is fetched
for from the cycle in which it is active. No
demotion starts while a debug halt flushes the active pool, because that flush
moves every active warp to pending anyway. A
pending warp that no longer waits is promoted when the pool has room, the warp
that has been ready longest going first, and it takes a free RFC slot if there
is one. An active warp that found no free slot (every slot still draining an
exiting warp, say) takes the next slot that frees, so that it does not run
from the MRF until its next demotion. It takes it in a cycle in which no warp
is promoted, it cannot issue and no issue register holds an instruction of
it. Everything it wrote before then is in the MRF or the write queue, and an
instruction issued before the assignment reads the MRF only. A warp takes part in promotion from the second cycle of its
readiness, when its ready age has been updated. Without that delay a
forced-out warp that is ready again in the cycle it reaches pending would
still carry its old age, win the place it has just freed, and leave the
starved warp it was demoted for waiting indefinitely.

Short-latency work
~~~~~~~~~~~~~~~~~~

The scheduler keeps two counts per warp: ``inflight`` counts every issued
instruction until its completion on ``done``, and ``long_inflight`` counts
memory instructions from a check with ``check_long`` to their ``done_long``.
The difference is the work that can still read or write the warp's RFC
slot. It covers every instruction before it reaches the load-store unit's
address check (its operands may not be read yet) and every result that is
written through write-back. A flush starts only when the difference is
zero. For example, a warp with a global load in flight and a shared load
behind it can flush as soon as the shared load has written back, without
waiting for the global load. Its data goes to the MRF write queue, or
through W to the slot the warp holds when the data arrives.

From the flush request to ``flush_done`` the warp issues nothing, whatever the
flush is for (a demotion, a debug halt, an exit or a kill), because W leaves
out the slot being walked. A debug halt withdrawn during the flush therefore
leaves the warp to finish its walk and go to pending.

Because ``done_long`` can come a cycle after ``done``, the scheduler adds a
load-store completion of the previous cycle back into the difference
(``lsu_done_q``), so the difference never falls below the real count. When
``done`` comes later than ``done_long``, the difference is one too high for
a cycle, which only delays a flush. ``aby_sched_track_checker`` asserts that
``long_inflight`` never exceeds ``inflight`` plus that correction, so a
``done_long`` that trails ``done`` by more than a cycle fails.

Forced demotion
~~~~~~~~~~~~~~~

Warps that spin on shared memory never wait on a long-latency register, so
they never demote themselves. A pending warp that has been ready for
``STARVE_CYCLES`` (64) cycles while the pool is full is starved. When no warp
has been promoted for ``STARVE_CYCLES`` cycles and there are more starved
warps than demoting warps, the scheduler starts a forced demotion of the longest-active warp that is not already demoting and
has been active for at least ``STARVE_CYCLES`` cycles, one start a cycle.
Each starved warp adds one demotion. The places go by ready age, to the warp
that has been ready longest, so a victim that drains slowly delays the starved
warp that is last in ready age, not necessarily the one it was started for.
The residency rule keeps the pool from
thrashing. With 46 starved warps at an active limit of 2, for example, every
warp would otherwise be forced out in the cycle after its promotion, having
issued at most one instruction.

We force nothing while the pool turns over by itself, because promotion takes
the warp that has been ready longest, so a starved warp waits for one
promotion per warp that has been ready longer, plus its own. Forcing warps out after a fixed residency regardless made
most demotions of the barrier-heavy kernels at an active limit of 8 forced
ones, and kept the RFC's single flush walker busy most of the time.

Issue under starvation
~~~~~~~~~~~~~~~~~~~~~~

A ready warp that has not issued for ``STARVE_CYCLES`` cycles is overdue, and
overdue warps go ahead of the greedy and oldest choices. Among overdue warps
the one that issued least recently goes first (a warp counts as issuing when
it is promoted). Ordering overdue warps by launch instead would let a set of
older warps that are all overdue keep a younger one out for good, which is
what happens when a slow unit frees the issue slot only every few hundred
cycles.

Progress bounds
~~~~~~~~~~~~~~~

The bounds below are checked in every simulation by
``rtl/sched/aby_sched_checker.sv``. W is the number of warp slots, A the
active limit in force, S the number of RFC slots and T = ``STARVE_CYCLES``.

.. list-table::
   :header-rows: 1

   * - bound
     - formula
     - large build, A = 8
     - small build, A = 4
   * - issue
     - T + A - 1
     - 71
     - 67
   * - promotion, excluding drain cycles
     - T(W + 1) + 8W + 3A
     - 3544
     - 1228

A ready active warp issues within the issue bound, counting only the cycles
in which its issue slot can take an instruction (the register path is ready
and the warp has no instruction in the other slot's output register). Within
T such cycles it is overdue, and after that at most A - 1 overdue warps that
issued less recently can go first, each once.

A ready pending warp is promoted within the promotion bound, counting every
cycle except drain cycles. A forced demotion is due when there are more
starved warps than demoting warps and a warp is left to demote, whatever the
time since the last promotion. A drain cycle is one in which the pool is
full, no forced demotion is due, and every demoting warp either still has short-latency
work in flight or waits for the RFC, which holds a flush request or is
flushing the warp's slot. The other cycles are the
scheduler's own. Before the warp is promoted at most W - 1 other warps are
promoted. Each of them costs a few cycles of the scheduler: its promotion,
the start, flush request and flush handshake of the demotion that made room,
and the slot drop if a warp exits instead. The formula allows eight such
cycles per warp, which leaves a small margin over the count. A cycle in which
a forced demotion is due but none starts, because a warp was promoted less
than T cycles ago, is also the scheduler's own, and each promotion opens at
most T of them, which is the T(W + 1) term. The cycles in which every active
warp that is not demoting is younger than T are among them, because when no
warp has been promoted for T cycles every active warp has been active for T
cycles. The checker counts these cycles, since its test for a due demotion
looks only at the starved and demoting counts.

Drain cycles are bounded by the other units. Let D_short be the longest time
a demoting warp's short-latency work stays in flight and D_flush the longest
slot flush in the RFC. Concurrent demotions drain together, flushes go one at
a time, and each round of demotions frees up to A places, so the whole wait
of a ready pending warp is at most::

   T(W + 1) + 8W + 3A + ceil((W - A) / A) * (D_short + min(A, S) * D_flush).

D_flush is a few cycles per dirty entry. D_short is a few cycles for the
integer and FP lanes and the divider's queue for a divide, but a memory
instruction counts until its address check, and the load-store unit checks
instructions in order. Behind a global access that waits for the L1 (a
32-line scattered store, or an atomic while the L1 runs one atomic at a
time) that can take hundreds to thousands of cycles, which is why the
checker leaves drain cycles out rather than assume a figure for them.

Load-store unit
---------------

``aby_lsu`` is a pipeline. Address generation and the checks of every lane
take fixed stages that never stall, so the check result reaches the
scheduler ``LSU_CHECK_LATENCY`` cycles after the unit accepts the
instruction, whatever older instructions are doing. Checked instructions
then wait in two in-order queues, one for the shared-memory banks and one
for the coalescer, and each queue drains at its own pace. Acceptance is the
one point where the two sides meet, as described under Timing.

.. list-table::
   :header-rows: 1

   * - stage
     - module
     - work
   * - G
     - ``aby_lsu_agen``
     - gather the beats of an instruction, add ``imm`` to each thread's address
   * - K
     - ``aby_lsu_agen``
     - class each active thread as shared or global, window, alignment and size checks, lowest faulting lane, shared word address at the CTA's base
   * - Q
     - ``aby_lsu_agen``, ``aby_lsu``
     - report the check to the scheduler and any fault, allocate a return tag, push into the shared queue, the global queue or both, first line of the global part
   * - P
     - ``aby_lsu_smem``
     - plan one bank pass for the head of the shared queue: a leader per bank, broadcast of equal words, replay of the rest
   * - B
     - ``aby_lsu_smem``
     - bank read or word write, then the modify write of a byte, halfword or atomic pass in the next cycle
   * - D
     - ``aby_lsu_smem``, ``aby_lsu_result``
     - load and atomic data of the pass into the instruction's result entry, commit after the last pass
   * - L
     - ``aby_lsu_coalesce``
     - one 128-byte line request a cycle from the head of the global queue, lowest pending lane first
   * - R
     - ``aby_lsu_return``
     - returned lines and the shared part of mixed loads to the MRF write queue, line counts and completion of tagged instructions

Timing
~~~~~~

All figures are in cycles and hold in both builds. An instruction is accepted
in the cycle its last beat is taken on ``exec``.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - cycles
   * - last beat accepted
     - ``check_valid`` (``LSU_CHECK_LATENCY``)
     - 2
   * - ``check_valid`` (Q)
     - first pass planned (P), with the shared queue empty
     - 1
   * - P
     - bank access (B), then read data written to the result entry (D)
     - 1, then 1
   * - D of the last pass
     - first write-back beat, with the port free
     - 1
   * - ``check_valid`` (Q)
     - first line request, with the global queue empty
     - 2
   * - bank pass of a byte or halfword store or an atomic
     - next pass planned into B
     - 2

The large build accepts an instruction every cycle and the small build every
two cycles, because each instruction takes two beats. ``exec.ready`` is low
only when a queue or the return tags could not take every instruction in G
and Q plus one more. An instruction in G may need a place in either queue
and a tag, because its class is known only at K, and one in Q needs only
what its check decided. So a full global queue or a shortage of tags also
holds back shared accesses at acceptance, and with them their checks. For
example, while global atomics of a histogram hold the L1's head, a shared
load of another warp waits on ``exec`` until the global queue has two free
places. ``ready`` does not depend on ``valid``, and the second beat in the
small build is always taken.

Check and report
~~~~~~~~~~~~~~~~

The check is the same as before. An address below the shared window's end is
shared and must lie below the CTA's shared size, any other address must lie
in the kernel's global window, and every lane must be aligned to its size.
Q reports ``check_valid`` for every instruction, a FENCE included, with
``check_fault`` and ``check_long`` as the boundary section defines them. A
faulting instruction also drives the fault port in that cycle. ``check_long``
is low only for an instruction whose active lanes are all shared and that
writes its result through write-back (a shared load or atomic), and the
other completions carry ``done_long``.

An instruction leaves Q as follows.

.. list-table::
   :header-rows: 1

   * - instruction
     - shared queue
     - global queue and tag
   * - all active lanes shared
     - yes
     - no
   * - all active lanes global
     - no
     - yes
   * - lanes in both spaces
     - yes
     - yes
   * - FENCE
     - yes, as a marker
     - yes, as a fence request
   * - faulting, no active lane, or killed before Q
     - yes, as an entry that accesses nothing
     - no

An entry that accesses nothing still passes P, B and D in one cycle each, so
that every instruction completes in one place and exactly once.

Shared-memory pipeline
~~~~~~~~~~~~~~~~~~~~~~

P works on the head of the shared queue with a pending mask, which is the
shared lanes for a first pass and the lanes left over by the previous pass
for a replay. Each bank serves its lowest pending lane and every other
pending lane on the same word, the same rule as before. When lanes are left,
the head stays and P replays it in the next cycle, so younger instructions
wait behind a conflict. When none are left, the head is popped, and the next
instruction's first pass can be planned in the following cycle. A
conflict-free access therefore takes one pass, and a stream of them runs at
one instruction a cycle in the large build. In the small build the 16 banks
serve 32 threads, so a unit-stride access takes two passes.

B drives the bank macros from the registered plan. Word stores write in B.
Byte and halfword stores and atomics read in B and write the merged word or
the atomic result in the next cycle. P plans nothing in the cycle in which B
reads for such a pass, so the modify write has the banks to itself and the
next pass reads the written word.
Atomics serve one lane per bank per pass, so lanes on one word apply in lane
order. D selects each served lane's word out of the read data and writes it
into the instruction's result entry.

``aby_lsu_result`` holds four result entries. P allocates one at the first
pass of each instruction and plans nothing when none is free. An entry is
committed with the last pass and leaves in order, either to write-back (a
shared-only instruction) or to the return path (a mixed instruction or a
FENCE marker). Write-back alternates between shared completions and tagged
completions when both wait, and a shared load or a held global result keeps
the port for all of its beats.

Global pipeline and return
~~~~~~~~~~~~~~~~~~~~~~~~~~

Q computes the first line of the global part (the line of its lowest global
lane and the lanes on it) and stores it with the queue entry, so L can send a
request in every cycle, also across instructions. While the L1 holds a
request, L holds it unchanged and prepares nothing new. After the last line
of the head is taken the head is popped. A FENCE sends one fence request.

Every instruction in the global queue holds one of 64 return tags from Q
until it completes. A tag counts the lines that still owe a response (loads,
atomics and the fence request), remembers whether every line has been sent,
and for a mixed instruction or a FENCE whether its shared part is still
open. A store's lines owe no response, so a store is complete once the L1
has taken its last line. The shared part of a mixed load passes the response
stage like a returned line and is written to the MRF write queue with cause
``MRFWR_LOAD``. The stage writes each line, and each shared part, as one
register write of ``BEATS`` beats from beat 0, and in the small build a beat
that holds none of the line's threads goes out with an empty mask. The MRF
counts a register write at its beat-0 row, so a line whose threads all sit
in the second beat (threads 16 to 31) still counts once. Only a kill drops
beats. A tag whose lines are all sent and answered and whose shared part is
done completes on write-back with ``wr_en`` low and ``done_long`` high, the
lowest such tag first, and is freed then.

One global load at a time can return through write-back instead, so that
its data reaches the RFC at W like other results. Q marks a tag as single
when the instruction is a load (not an atomic) whose active lanes are all
global and on one line, whose destination is not x0, and while the RFC is
not bypassed. A single tag's response that arrives while the held result
register was empty at the start of the cycle is extracted into that
register instead of entering the response stage, and the tag's line count
falls as it would at the stage's last beat. The tag then completes through
the completion register as usual, and that completion carries the held
data. It leaves on write-back in ``BEATS`` beats with ``wr_en`` set while
its warp is live, and its last beat is the
completion with ``done_long``. The register is free again after that beat.
Any other response, including a single one that finds the register busy or
draining, takes the response stage, so nothing waits for the register. The
capture decision reads only the tag's single bit and the register's busy
flop, and the write-back source is chosen from flops, so ``wb_lsu.ready``
reaches neither the response path nor ``mrfwr_lsu``.

For example, ``LW x5, 0(x6)`` of a warp whose 32 threads read one 128-byte
line hits in the L1. Its response is captured, its completion leaves as one
data beat in the large build (two in the small build), and at W the data
allocates an RFC entry for x5 if the warp holds a slot. If the warp was
demoted meanwhile, the data goes to the MRF write queue, and either way the
scoreboard bit of x5 clears only with the last beat.

FENCE
~~~~~

A FENCE enters both queues. Its marker leaves the shared queue only after
every older shared access has finished its passes, and its fence request
leaves the global queue only after every older global access has sent all
of its lines. It completes when the marker is through and the L1 answers the
fence request, which it does once every older write is acknowledged. So a
FENCE completes only after every older memory instruction of its warp has
left both queues, and the scheduler issues nothing more from the warp until
then.

Killed warps
~~~~~~~~~~~~

An instruction that has passed Q before its warp is killed is performed in
full, which the memory model allows for an access in flight at a kill. This
also keeps the faulting warp's older stores exact, because they are older
than its fault and may still be queued. Its register writes are dropped:
``wr_en`` is low on write-back and the return path drops its MRF writes,
both checked against ``warp_killed`` when the write is offered. An
instruction that reaches Q after the kill accesses nothing. Q also counts a
CTA as killed from the cycle after it reports a fault of one of its warps
until the control unit's ``kill_valid`` for that CTA (or the next
``kernel_start``), because ``warp_killed`` rises two cycles after the fault.
A fault of a warp that is already killed does not set this flag, since no
second ``kill_valid`` would clear it. A younger instruction of
another warp of that CTA, one cycle behind the faulting one, therefore
accesses nothing either. Every instruction still completes once, so the
scheduler and the control unit see the warp drain.

What the scheduler sees
~~~~~~~~~~~~~~~~~~~~~~~

The signals and their meanings on ``aby_lsu_sched_if`` are unchanged. The
check now comes exactly ``LSU_CHECK_LATENCY`` cycles after the last beat is
accepted, so once accepted an instruction's check no longer waits behind
another warp's global access. Acceptance itself can still wait for global
queue places and tags, as described under Timing. Completions of one warp's memory
instructions may now come out of issue order, because the two queues run
independently. A mixed instruction and a FENCE complete once, when both of
their parts are done.

L1 data cache
-------------

The L1 (``aby_l1d``) takes one line request a cycle from the load-store unit
in order. A request that must wait for a same-line rule, a free MSHR, a free
way or a free atomic slot holds the head, so younger requests never pass it.
The top module joins the modules below and builds the line image of a store
(``aby_l1d_store_line``).

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``aby_l1d_intake``
     - the head and spare request registers in front of the accept decision, and the running flag
   * - ``aby_l1d_accept``
     - the accept decision for the head request, and the segment count of a store hit
   * - ``aby_l1d_array``
     - the one port of the data array and its arbitration among direct beats, store hits, installs and reads
   * - ``aby_l1d_report``
     - registered miss reports, hit and miss counts, instruction fill beats toward fetch, bus faults and the pending-write flag
   * - ``aby_l1d_mshr``
     - tags and valid and reserved bits in flops, the MSHR file, hit and merge lookup, victim choice, AR issue, same-line searches for the write queue and the atomic slots
   * - ``aby_l1d_fill``
     - R channel, line fill buffers (``L1_FILL_BUFFERS``, eight in the large build and four in the small build), installs of whole lines, the queue of direct beats
   * - ``aby_l1d_reader``
     - target RAM of merged loads, hit queue, array and fill buffer reads, the response register
   * - ``aby_l1d_wq``
     - store data queue, AW and W issue, in-order B tracking of stores
   * - ``aby_l1d_atomic``
     - global atomic slots, the apply engine, exclusive writes

The MSHR, fill, reader, write-queue, atomic, intake and report modules each
have a checker bound to them (``aby_l1d_*_checker``), and ``aby_l1d_checker``
watches the AXI4 master as a whole.

Accepting requests
~~~~~~~~~~~~~~~~~~

A request first enters the intake, a head register and a spare register
behind it. ``req_ready`` is high while the spare is empty, so it comes from
flops, and a request sent in one cycle is at the head in the next. The accept
decision takes the head, using its fields and state held in flops. Every
kind of request can be taken in consecutive cycles. The table gives what each
kind needs in the cycle it is at the head.

.. list-table::
   :header-rows: 1

   * - request
     - taken when
   * - load that hits
     - the four-entry hit queue has room
   * - load that merges
     - always, since merging needs an open MSHR of the line with fewer than four targets
   * - load that misses
     - a free MSHR that no instruction fill takes in the same cycle, an unreserved way in its set, no hit of its set in the hit queue, and no same-line rule holding it
   * - store
     - the write queue has a data entry and a B entry free, no load MSHR of the line is completing, and for a hit no hit of its set is queued. A word store that hits also needs the array port, which a direct beat can take from it
   * - atomic
     - a free slot, a free MSHR other than MSHR 0 that no instruction fill takes in the same cycle, and no write of the line pending
   * - fence
     - no write or atomic in flight and no fence response waiting

The hit queue drains one line read a cycle in the large build and one
32-byte segment a cycle in the small build, so a stream of hitting loads is
taken every cycle in the large build and every fourth cycle in the small
build. The write queue holds four lines, and the issuer sends a line's four W
beats and then takes one idle cycle, so once the queue is full a long stream
of store lines is taken at one line every five cycles.

Merges and new misses write the target RAM, which has one port. They take it
ahead of the MSHR being served, and the server waits for a cycle without a
write. This cannot starve the server for long, because the writes stop once
every MSHR is taken and every open MSHR holds four targets.

A hit waiting in the hit queue holds off a new miss and a store hit of the
same set. Either one could change a way of that set (a fill into a victim way,
new words from the store) before the hit reads it. Only the set is compared,
which keeps the check off the tag compare in the accept path.

Fills
~~~~~

A load miss takes an MSHR and reserves a way, and its line is read on
ARID = MSHR number. The first beat of the line claims a free fill buffer if
there is one, and the remaining beats of that ID follow it there. A complete
buffer is written to the reserved way in one array access in the large build
(four in the small build) and serves its merged loads without touching the
array.

A line whose first beat found no free buffer goes to its way beat by beat.
Those beats wait in an eight-entry queue and are normally written in cycles
when no install, store hit or read wants the array. An install frees a fill
buffer, so giving it the port first keeps the next line off the port
altogether. Reads must not keep the queue waiting for long, though, because a
warp spinning on a flag that hits in the L1 would hold the port for as long as
it spins, and the lines behind it would never complete. So the queue takes the
port ahead of everyone when it is full (a further direct beat then holds R
until it has room) and when its head beat has waited 16 cycles. A queued beat
therefore reaches the array within 136 cycles (eight beats, each at most 17
cycles at the head), and ``aby_l1d_fill_checker`` asserts that bound. We do
not give a half-full queue priority over reads, because in the streaming case
below that delays the reads that free direct lines' MSHRs. With four fill
buffers in the large build it lowered the whole-stream figure from 26.3 to
22.8 bytes a cycle.

A direct line counts as complete, and may be served, only once its last beat
is in the array. Until then its MSHR, its reserved way and its no-install flag
stay as they are, so a store, a fence or an atomic that arrives while beats are
still queued marks the line no-install as it would during the read, and the
line never becomes valid with old data.

Global atomics
~~~~~~~~~~~~~~

An atomic request takes one of four slots and an MSHR other than MSHR 0,
because AWID 0 belongs to the stores. The slot reads the line with ARLOCK on
the MSHR's ID into its own line buffer and then waits for one engine that is
shared by all slots. The engine applies every word of the line in parallel.
Lanes that hit the same word are chained in lane order, one per cycle, and
each lane returns the word as it was before its own update. For example, if
lanes 2, 9 and 17 add to word 5 and the other lanes hit distinct words, the
first cycle applies every lane except 9 and 17, the second applies lane 9 to
lane 2's result, and the third applies lane 17.

When the engine is done and no older load of the line is in flight, the slot
writes the line back with AWLOCK, the read's ID, address, size and length, and
strobes on every word that an atomic lane applied to, whether or not its value
changed (a failed AMOCAS or an add of zero still sets its strobes). EXOKAY
ends the sequence. OKAY sends the slot back to the exclusive read, and the
lanes are applied again to the new line. The slot keeps its MSHR (and with it the ID), its operands and its line
until B arrives, and the old values go back to the load-store unit only after
EXOKAY, so a failed write can always be retried and no old value is returned
twice. An OKAY on the exclusive read, or an error on either half, ends the
sequence with a bus error and no write.

Slots never share a line. An atomic waits at the head while its line has a
slot or an unacknowledged store. A load MSHR of the line is closed to merges
and will not install, and the exclusive write waits until that load's data is
in. The atomic's own MSHR is no-install and never takes merges. A younger load
of the line misses and waits at the head until the slot has answered, and a
younger store waits at the head of the store queue for the same point, because
the store queue holds its head while any MSHR of the head's line is valid. An
L2 that reorders writes of different IDs therefore never sees a store of the
line before the atomic's EXOKAY. Atomics of
different lines, from any warps, run their round trips at the same time.

Measured throughput
~~~~~~~~~~~~~~~~~~~

``make unit TEST=l1d`` prints every figure below. The streaming case sends 256
full-line loads against an L2 with a fixed 200-cycle latency and R beats that
switch ID on a quarter of the beats. We give it two ways. The whole-stream
figure divides all bytes by all cycles, so it carries the first 200-cycle
round trip and cannot pass about 26.8 bytes a cycle in the large build (1,024
beats take at least 1,024 cycles after the first 205). The sustained figure
counts the bytes from the second response to the last over the cycles between
the first and the last, which is the rate the MSHRs are sized for. The
testbench fails if it is below 95% of the bound (32 bytes a cycle on the R
channel in the large build, 16 lines a round trip in the small build).

The accept rates come from back-to-back requests of one kind: 64 loads to
eight lines that hit, one miss per MSHR to distinct lines while earlier fills
are served, four store lines into an empty write queue, and 32 store lines in
a row. The histogram case sends 64 AMOADD requests of 32 lanes each, adding
one to random words of eight lines, against the 200-cycle L2.

.. list-table::
   :header-rows: 1

   * - case
     - large build
     - small build
   * - streaming loads, whole stream, bytes per cycle
     - 26.5
     - 8.5
   * - streaming loads, sustained, bytes per cycle
     - 31.9 (R never stalled by the L1)
     - 10.8
   * - hitting loads, requests per cycle
     - 1.00
     - 0.26
   * - misses to distinct lines, requests per cycle
     - 1.00
     - 1.00
   * - four store lines, requests per cycle
     - 1.00
     - 1.00
   * - 32 store lines, requests per cycle
     - 0.22
     - 0.22
   * - histogram atomics, lanes per cycle
     - 0.44
     - 0.46

With four fill buffers the large build sent 496 of the stream's 1,024 beats
to the array one by one, and the direct queue stalled R for 6 of them. With
eight it sends 172, R is never stalled, and the last fraction of a byte comes
from cycles in which the L2 model has no read due. In the small build the 16
MSHRs bound streaming at 10.2 bytes a cycle. Its stream is only four round
trips long, so the window from the first to the last response leaves out part
of one, and the sustained figure stands slightly above that bound. Atomics of one line still take
one exclusive round trip each, so a kernel whose bins fit in two lines, as in
the suite's histogram, keeps at most two sequences in flight.

Register path
-------------

The register path is ``aby_rfc`` at R and W and ``aby_mrf`` between them. At
R the RFC matches the sources of an issued instruction against its warp's
slot and hands the instruction to the MRF with the data of every hit. An
instruction that still has to read the MRF takes one of the four
collectors, and so does every memory instruction. Any other instruction whose
sources are all hits, disabled or unwritten goes to one of the two dispatch
registers of its issue slot. At W the RFC matches each result
against the current tags and either updates an entry or sends the write to
the MRF write queue, together with evictions and demotion flushes.

RFC entries
~~~~~~~~~~~

An entry holds one warp register for the threads written since it was
allocated. Besides its tag it keeps two masks of one bit per thread: the
filled mask (threads whose latest value is in the entry) and the dead mask
(threads a DEAD hint has marked). Every filled thread is dirty, because only
results allocate. The threads an entry does not hold keep their latest value
in the MRF or the write queue.

.. list-table::
   :header-rows: 1

   * - event
     - entry
     - MRF write queue
   * - result that hits at W
     - written threads updated, added to filled, cleared in dead
     - nothing
   * - result that misses at W (first beat, slot held, not an FMA accumulator)
     - FIFO victim replaced, filled set to the written threads
     - the victim's filled and live threads
   * - source at R whose entry holds every active thread
     - read (a hit)
     - nothing
   * - source at R whose entry lacks an active thread (a merge)
     - removed, and the instruction waits at R for that cycle
     - the entry's filled and live threads, which the source's MRF read then waits for
   * - global load or atomic at R
     - its destination entry removed
     - the entry's live threads first, if some of them lie outside the load's mask, or always for an AMOCAS in issue slot 0 of the large build
   * - DEAD at R that leaves no filled thread live
     - removed, counted as an elided write
     - nothing
   * - demotion or halt flush
     - every entry removed
     - each entry's filled and live threads

Global-load data from the held result follows the rows for results. Rule 4
has removed its destination's entry at issue, and the scoreboard keeps every
other writer of the register away until it completes, so its first beat
always allocates or goes to the queue. Only its second beat in the small
build can hit, on the entry its first beat allocated. Its warp can be
demoted between the two beats, because the load is long work, so the RFC
accepts a write-back flush only when the slot has no entry waiting for a
later beat. The second beat hits without needing queue room, so the wait
is a few cycles. Walking the slot earlier would send the register to the
MRF as two writes, and the MRF counts a register write at its first beat
only.

Issue slot 0 of the large build takes no FMA, so its lane has no read port
for a third source. The only three-source instruction it takes is AMOCAS,
whose third source is its own destination. When that register is cached, R1
writes the entry back as it would a load's partly live destination, and the
source reads the MRF behind the write.

Divergent code is the reason for the filled mask. In a reduction level the
threads below the stride compute ``x7`` and ``x10`` under a partial mask,
read them under the same mask and mark them dead before the branch
reconverges, so neither value ever reaches the MRF. A register written on one
side of a branch and read after the reconvergence is merged once, at its first
full-mask read. That costs the same MRF write and read as sending the partial
result to the MRF directly would have. Each issue lane sends at most one entry
a cycle to the queue at R (a load's own destination first, then the lowest
merging entry), after the flush walker and before the write-back ports.

RFC modules
~~~~~~~~~~~

``aby_rfc`` connects the parts below, registers the pins of the victim
choice and the completions, and counts the events. Each part has its own
bound checker where it carries invariants.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``aby_rfc_tags``
     - tags, valid, dirty, pending, filled and dead masks and FIFO pointers of every slot, victim candidates ranked per slot
   * - ``aby_rfc_rstage``
     - R1 and R2 of each issue lane, R2's registered offer, hits and data, ``issue.ready``
   * - ``aby_rfc_wb_buffer``
     - three-place input buffer of one write-back port, one per port
   * - ``aby_rfc_wstage``
     - the W-stage match of each buffered result and each port's victim
   * - ``aby_rfc_queue``
     - write-queue arbitration, the push stage and the registered write-queue ports
   * - ``aby_rfc_update``
     - entry updates of a cycle and the registered data write of each port
   * - ``aby_rfc_flush``
     - slot ownership and the flush walker
   * - ``aby_rfc_data``
     - slot data (``aby_rfc_slot_data``, one per slot) with its clock gates, its read selects and the push stage's read of the entries it sends

Two-stage read
~~~~~~~~~~~~~~

The R stage is two cycles, R1 and R2, in each issue lane. R1 compares the
sources of the instruction against its warp's slot and registers what it
found: for each source a hit entry (one-hot) or a miss, the entries to merge,
the load's destination entry and whether it must be written back, and the
entries its DEAD hint names. In the cycle the instruction moves to R2, the
data of each hit is read by the entry R1 keeps and registered with it. R2
works only from those registers. It makes the R-stage write-queue pushes,
applies the DEAD hint and the load's removal, and offers the instruction to
the collectors with the hit bits and the data on ``aby_operand_if``, all
straight from flops. The offer itself is a flop, set a cycle ahead from
R2's next state and the flush walker's next state, and
``aby_rfc_rstage_checker`` asserts that it equals R2 with its pushes made
and no flush on its slot. The tag compares and cover checks therefore never
share a path with the write-queue grant or the collector decision.

R1 matches only when the slot's owner is the instruction's own warp and no
flush is running on the slot, so an instruction of a killed warp whose slot
has been dropped and given to another warp matches nothing. R1 compares
against the tags as they are in its own cycle. A W-stage
allocation, a flush step, a slot drop or an R2 removal can change an entry in
that same cycle, so every registered entry is cleared if its entry is
allocated or cleared in that cycle. A source whose entry was taken this way
becomes a miss and reads the MRF, where the victim's write-back or the
flushed value is already visible to the read. The write reaches the queue a
cycle after it is taken, and in that cycle the queue shows it to reads as if
it were queued (see Push stage). A W-stage write that hits a matched entry cannot occur, because the
scoreboard holds every source and destination of an issued instruction free
of results in flight.

Every R2 action on an entry happens in R2's first offered cycle, the cycle
in which the instruction is first offered to the collectors. In that cycle
the DEAD hint sets dead bits and frees entries, and a load's destination
entry is dropped. The hit data was read a cycle or more earlier and cannot
have changed since, because its entries are pinned and the scoreboard keeps
every write of a source away. The
R-stage write-backs (merges and a load's spill) come before that cycle,
because they need write-queue places. R2 makes them first, one entry a cycle
as the single-cycle R stage did, and its first offered cycle follows the last
of them. For example, ``FADD.S f4, f1, f2`` with f1 and f2 both held as
partial entries is in R1 in cycle c, pushes f1 in c+1 and f2 in c+2, and is
first offered in c+3, with its entries pinned from c+1 to c+3. That keeps a merged
source from reaching a collector in the cycle its entry is pushed, before the
queue's written bit is set.

The entries that R1 registered are pinned from the cycle after R1 up to and
including R2's first offered cycle. A pinned entry is not a victim, and the
flush walker never meets one because a slot is flushed only when its warp
has nothing in flight (a slot drop of a killed warp clears R2's entries, and
R2 then treats every source as a miss and acts on no entry). After that cycle
R2 holds its data and no longer refers to the entries, so a warp's own
results can allocate over them while R2 waits for a collector. This is the
case that design review row D2 describes.

W-stage victims exclude the entries that another write of the same cycle
hits, the entries whose later beats are still to come, and the pinned
entries. Two allocations in one slot in one cycle take candidates of
different rank, so they never share a victim (row D4). The pins are flops, so
the victim choice no longer depends on anything computed at R in the same
cycle. The hold-back of one entry per R lane that the single-cycle R stage
used is removed. An instruction pins at most three entries (FMADD, an AMO
or AMOCAS, whose destination is also a source, or a three-register DEAD), so
four allocations in one slot in one cycle can leave one port without a
victim, and that port then waits. The pins last one cycle unless R2 waits for
write-queue places, and R2's pushes go ahead of the W-stage ports, so the
wait is short and cannot deadlock.

Two instructions of one warp can be in the two lanes, the younger one issued
a cycle later. The younger one does not leave R1 while the other lane holds
an older instruction of its warp in R1 or R2, and it leaves R1 at the
earliest in the cycle the older one is accepted by the collectors. So it is
matched after the older one's removals and DEAD hints, and one warp never
has two instructions in R2 at once. This replaces ``r_behind``. It also
bounds the pins in a slot to those of one instruction.

The write-queue grant now starts from flops on the R side. R2's need for a
push is a registered entry mask, and its lowest entry is the writer. The
writers keep their order (flush walker, R2 lanes, the four W-stage ports), so
the grant count and the port select of each write-queue port no longer wait
on the source match.

R1 and R2 form a pipeline with one instruction in each. R1 moves into R2 when
R2 is empty or its instruction is accepted in that cycle, and ``issue.ready``
is high when R1 is empty or moves. A stream of instructions therefore still
takes one instruction a cycle per issue lane, and the MRF's collectors and
dispatch registers see the same handshake as before, with the data arriving
with ``valid``. Each instruction takes one more cycle from I to X. The added
cycle lengthens a warp's short-latency work in flight by one cycle and so
adds one cycle to D_short.

Push stage
~~~~~~~~~~

The W stage grants write-queue places in its own cycle against the queue's
credits, and every push then leaves the RFC from registers. In the cycle
after the grant the push stage drives the warp, register, beat, lane mask,
sequence number and cause of each push onto its port, and reads the entry a
sent register comes from through the port's read select. The data goes into
a register and reaches the port one cycle after ``valid``. The queue writes
that data into the entry it allocated, and a bank whose oldest entry is that
push writes the data straight from the port in the same cycle. An entry is
never skipped for a younger one, because that could reorder two writes of
one register.

A push spends the cycle after its grant in the RFC's port register. The
queue shows it in that cycle to the read search, to the written bits that
the collectors read and to the warps' busy bits, at the entry it is about to
take, so every read, debug read and warp exit treats it exactly as a queued
write (design review row H1). The credit makes sure the entry is free.

An entry must still hold the old value when the push stage reads it. Every
data write of the W stage, a hit as well as an allocation, is therefore
registered with its port's threads and lane data and lands at the end of the
next cycle. The tags, valid, dirty, filled and dead bits change at the end
of the W cycle as before. A hit and an allocation of one entry never land
together, because a hit on an entry allocated in the cycle before can only
be the next beat of the same register, which reaches W a cycle later. The
late write is safe for the reads of the R stage, because nothing reads an
entry in the cycle after it is written. An R1 match in an allocation cycle is
cleared by the entry change rule, an R2 instruction that still has to read
holds its entries pinned so they are never victims, the scoreboard keeps
reads of a register away until a cycle after its result's W, and an R1 match
one cycle later reads at R2 after the data has landed.

For example, warp 3 finishes ``FADD.S f5`` on the FP port in cycle t and
misses in its slot. The FIFO victim is entry 0 with a dirty f9. In cycle t
the entry's tag becomes f5 and port 1 is granted for f9. In t+1 the port
register offers the write of f9 with its mask, the push stage reads entry 0,
which still holds f9, and at the end of t+1 the value of f5 lands in entry
0. In t+2 the data of f9 reaches the queue. A read of f9 matched at R1 in t
misses, is offered to the collectors in t+1 and finds the write of f9 in the
queue's view, and a read of f5 matched at t+1 reads entry 0 at R2 in t+2.

The same holds for the other entries the push stage reads. A flushed entry
or one pushed at R2 is freed in the grant cycle. An allocation that takes it
in the next cycle lands one cycle after that, when the push stage has read
it. An entry written in cycle t-1 can be a victim in t, and its value from
t-1 has landed by the time the push stage reads it in t+1.

Victim candidates are ranked per slot from flops, so the ranking runs
alongside the W-stage match. The ranking excludes the pending entries and a
registered pin mask, which is worked out a cycle ahead from the entries R1
would bring into R2 and the entries R2 pins now. Leaving out R1's removals
and R2's own act and pushes keeps the collector handshake and the grants off
that path, at the cost of keeping an entry out of the choice for one cycle
too many. ``aby_rfc_checker`` asserts that the registered mask covers every
pin of R2. Every entry gets a rank. The W stage then skips candidates that a
write of its own cycle hits and takes the usable candidate whose place among
the usable ones equals the number of allocating ports of its slot below it.
Skipping keeps the order of the remaining candidates, so the choice is the
one the earlier ranking after the hits would have made.

RFC boundary timing
~~~~~~~~~~~~~~~~~~~

Every output of the RFC toward another unit comes from a flop, and every
result enters through the port's buffer, so three latencies are a cycle
longer than the same-cycle design had them. The scoreboard therefore
releases a register two cycles after its last beat's handshake at the
earliest. Nothing in the scheduler waits for a fixed count of these cycles,
and the load-store unit's ``done_long`` follows ``done`` through
``retire_long``.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - cycles
   * - a result's handshake on ``aby_wb_if``
     - its W cycle
     - 1 or more (the buffer holds three results, and ``ready`` is low only while all three places are full)
   * - W cycle of a result's last beat
     - ``done`` and ``retire_long``
     - 1
   * - write-queue grant at W, R2 or the flush walker
     - ``valid`` on ``mrfwr0`` or ``mrfwr1``
     - 1
   * - ``valid`` on an RFC write-queue port
     - ``data`` of that push
     - 1
   * - ``ready`` (a credit) on an RFC write-queue port
     - the push it allows
     - 1
   * - W cycle of a hit or an allocation
     - its data in the slot
     - 1

The cause of each write-queue push does not change. A dirty victim is
``MRFWR_EVICT``, the flush walker ``MRFWR_FLUSH``, an R2 push of a load's
destination or a merging entry ``MRFWR_SPILL``, a direct result under a
partial mask ``MRFWR_PARTIAL``, an FMA accumulator written around the RFC
``MRFWR_ACCUM``, and every result of a warp without a slot or under bypass
``MRFWR_UNCACHED``.

Write queue
~~~~~~~~~~~

Every MRF write waits in the write queue (``aby_mrf_wq``) until its logical
bank takes it. The queue is a pool of eight entries rather than a FIFO. A
write takes the lowest free entry, up to four a cycle (one per port), and an
age matrix records which of any two held entries came first. Each logical
bank offers its own oldest entry to the bank arbiter (an RFC push whose data
arrives in this cycle with that data taken from the port), so up to ``MRF_BANKS``
writes retire in one cycle (four in the large build, two in the small build).
A warp register lives in exactly one logical bank, so two writes of the same
register always retire in the order they arrived, and that is the only order
the coherence rules need. Writes of different registers may pass each other.

For example, warp 3 writes x5 (bank 0) and then x6 (bank 1) while bank 0 is
serving a collector read. x6 retires at once and x5 waits for bank 0. If an
eviction of x5 arrives meanwhile, it is younger than the first write of x5 in
the age matrix and retires after it.

Reads search every held entry by warp and register. A read of a register
with a queued write is not requested until that write has retired, so an
evicted value is never read stale and late load data never lands under an
older write-back. The queue also keeps the written bit of every register row.
The first write of a row is stored with all lanes enabled and zeros in the
lanes its mask leaves off.

The RFC ports push from the RFC's registers a cycle after their grant, so
their readies are credits that the queue registers. A credit is given only
when the entries left after the cycle, less the credits given in that cycle,
cover it, and a push on a credit always finds a free entry. In the cycle a
credit push arrives the queue shows it to the read search, to the written
bits and to the warps' busy bits at the entry it takes, so a read sees it as
queued from the cycle after its grant, as it did when the push came in the
grant cycle. The ``count`` output includes these pushes. The load-store and
control ports are ready when one and two entries are free beyond the credits
and the credit pushes of the cycle. For example, with five entries held, two
credits given and one credit push arriving, the load-store port is not
ready (5 + 2 + 1 + 1 > 8), and the queue gives no credit for the next cycle
unless an entry retires.

The checker ``aby_mrf_wq_checker`` stamps every write as it arrives, apart
from the age matrix, and asserts that two writes of one register retire in
stamp order, that every pair of held entries is ordered one way only, that a
bank with a held write always offers one, that a write retires only
through its own bank, that no entry retires before its data is in, that an
RFC port pushes only on a credit and that the credits never promise more
entries than are free. ``aby_mrf_checker`` asserts that no read is granted
while a write of its register is queued, and ``aby_mrf_debug_checker``
asserts the same of a debug read.

Collectors
~~~~~~~~~~

A collector holds an instruction that reads the MRF from the cycle R2 hands
it over until its last beat is loaded into its unit's dispatch flops. With one
MRF source and no conflict the large build goes through these cycles.

.. list-table::
   :header-rows: 1

   * - cycle
     - collector
   * - A
     - R2 hands the instruction over, the RFC data of its hits is captured and a pending bit is set for every source row to read
   * - A + 1
     - the read wins its bank and the SRAM is read
   * - A + 2
     - the data returns, the instruction is picked for its unit and loaded into the unit's dispatch flops with that data taken straight from the bank, and the collector is released
   * - A + 3
     - the unit sees the instruction on its ``exec`` port, and the collector is free to R2 again

A collector therefore turns over every three cycles, and the four of them can
take 1.33 instructions a cycle. Each lost arbitration or wait on a queued
write adds a cycle. In the small build every source is read as two rows of
one bank, so the second row returns a cycle after the first. Beat 0 is then
picked from the register in the cycle beat 1's rows return, and only an
instruction with no thread in beat 1 takes its operands straight from the
banks.

In ``msgemm4x4`` (``make measure``, large build) a collector stays held for
3.1 cycles after the accept on average, and R2 gets 0.82 collectors a cycle.
Read grants take 1.4 of those cycles, because sources of one instruction that
share a bank are read one after another.

For every source whose read of the picked beat returns in that cycle, the
dispatch flops take the output of that source's bank, and every other operand
comes from the collector register. Sources in different banks return
together, so the match of holder, source and beat is made for every bank
(with three sources in three banks all three operands come from the banks).
``aby_mrf_checker`` keeps its own arrival bit per holder, source and beat and
asserts that every operand of a picked beat has arrived or arrives in that
cycle.

A memory instruction takes a collector even when it reads nothing from the
MRF. The load-store unit can refuse it for hundreds of cycles, and in a
dispatch register it would hold up the all-hit instructions of its issue
lane, which in the small build is every warp. The instructions behind it in
its warp find an older collector and take collectors too, and the scheduler's
memory-bound limit keeps all of them within three collectors. Once its last
beat is in the load-store unit's dispatch flops the memory instruction has
left its collector, so an instruction of the same warp also takes a
collector while those flops hold a beat of its warp.

A collector is free to R2 only from the cycle after its release, so the free
count comes from flops, and ``aby_mrf_collect_checker`` asserts that no lane
takes a collector in its release cycle.

Acceptance from R2
~~~~~~~~~~~~~~~~~~

``operand.ready`` comes from the MRF's own flops, so no path runs from R2's
instruction or from a unit's ``ready`` through the MRF back into R2's accept
and the R1 move. Whether an instruction needs a collector depends on the
instruction (its misses, the written bits and the collectors of its warp), so
the ready cannot know it in the first cycle of an offer. We handle that as
follows.

* In the first cycle of an offer the lane is ready when both a collector and
  one of its dispatch registers are free, so either kind of instruction can
  be taken.
* An offer that is refused has its need registered, and from the next cycle
  the lane is ready when a holder of the needed kind is free. The need of a
  waiting offer can only fall (an older collector of its warp can leave, but
  none can arrive), so an instruction taken on a registered need that has
  since gone simply holds a collector it does not read from.
  ``aby_mrf_collect_checker`` asserts that no offer has a need that its
  registered need lacks.
* With two issue lanes and one free collector, a lane known to wait for a
  collector gets it ahead of a lane whose need is unknown, and two waiting
  lanes take turns.

Each issue lane has two dispatch registers. A dispatch register is free to R2
only from the cycle after its instruction leaves, so with one register a
stream of all-hit instructions would be taken every other cycle. With two the
stream is taken every cycle, as before.

In the first cycle of an offer its payload is written into both of its
candidates, the collector and the dispatch register, and only the one taken is
marked valid. The wide write enables then wait only for the ready and
``valid``, and not for the need, which comes late through the 3,072 written
bits. The holder that was not taken was free and stays free.

Dispatch flops
~~~~~~~~~~~~~~

Every ``exec`` output (``valid``, ``inst``, ``beat`` and the three operands)
comes from a dispatch flop of the unit. Each cycle each unit picks its oldest
holder whose reads are done and that has no older holder of its warp, and
loads the picked beat into its flops when they are empty or their beat is
taken in that cycle. A holder leaves when its last beat is loaded. Between
the beats of one instruction the unit stays with that holder, so the beats of
an instruction reach the unit in order and back to back.

The flops add one cycle from C to X for every instruction. A collector still
turns over in three cycles, and the scoreboard still releases a register when
its result completes at W, so issue is unchanged apart from the longer
latency of each result.

A beat may wait in one unit's flops while a younger instruction of its warp
is picked for another unit. To keep the warp in issue order at the units, the
younger beat is then loaded but left invalid, and its holder kept, unless the
older beat is taken in the same cycle. A unit's ``ready`` therefore reaches
only the valid flops, the holder state and the enables of the dispatch flops,
and never the pick or the operand select. Once the older beat has been refused
for a cycle, the younger holder drops out of the pick until that beat is
taken, because otherwise a unit that refuses for hundreds of cycles (the
load-store unit behind a full global queue) would keep the other unit picking
a holder that cannot go, and the collectors behind it would fill. ``aby_mrf_dispatch_checker`` asserts
that two units never hold beats of one warp, that a refused beat stays
unchanged, and that the beats of an instruction are loaded back to back.

For example, warp 2 has an ``FLW`` in the load-store unit's flops and an
``ADDI`` in a collector behind it. If the unit takes the ``FLW`` in its first
offered cycle, the ``ADDI`` is loaded into the integer lanes' flops in that
same cycle and offered in the next. If the unit refuses the ``FLW``, the
``ADDI`` is picked once and held back, then leaves the pick while the
integer lanes serve other warps, and comes back in the cycle after the
``FLW`` is taken.

Bank arbiter
~~~~~~~~~~~~

Each logical bank grants one access a cycle.

.. list-table::
   :header-rows: 1

   * - condition
     - bank goes to
   * - more than four entries queued, or any read waits on a queued write
     - the oldest queued write of the bank, then reads
   * - otherwise
     - reads (oldest holder first, lowest source first), then the oldest queued write
   * - no read and no write for the bank
     - a pending debug read

Writes also go first while a read waits on the queue, because that read can
only go ahead once the write has left. A bank conflict is counted once per
losing read or write per cycle.

Register traffic
~~~~~~~~~~~~~~~~

``make measure BUILDS=large`` gives these falls in MRF reads and writes
against the same run with the RFC bypassed (targets 35% and 45%).

.. list-table::
   :header-rows: 1

   * - kernel
     - reads fall
     - writes fall
   * - mbitonic
     - 28.1%
     - 21.2%
   * - mhistogram
     - 41.2%
     - 31.1%
   * - mreduction
     - 48.7%
     - 26.3%
   * - msaxpy
     - 37.9%
     - 30.9%
   * - msgemm
     - 6.1%
     - 2.5%
   * - mstencil
     - 39.0%
     - 34.1%
   * - suite
     - 16.8%
     - 12.5%

Between demotions six entries are enough: a live victim is rare, and results
written under a partial mask now stay in the RFC until they die. Most of the
remaining MRF writes are demotion flushes and global load data, and most of
the remaining reads are of values flushed at a demotion, because a read miss
does not allocate. In ``msgemm`` the warps are demoted about every four
instructions (69,245 demotions for 275,712 issued instructions). Barriers
(17 per warp) and L1 misses (7,181) account for fewer than 10,000 of them.
The rest are forced by starving pending warps, because all 48 warps are
always ready. Each flush writes the loaded A and B values back and the pointers are
then read from the MRF for the rest of the tile, and every FMA also reads and
writes its accumulator in the MRF.

Write throughput
~~~~~~~~~~~~~~~~

``make unit TEST=regpath`` drives three streams with the RFC bypassed and
every unit always ready, and reports for each the result beats drained from
the write queue per cycle and the cycles in which a write-back port held a
result that it could not hand over. The testbench fails if the write-back
ports stall in more than 5% of the cycles of the first two streams, or if the
large build's writes-only stream drains no more than one write a cycle. The
figures of the single-retire queue that this design replaced were taken with
the same testbench and seed.

.. list-table::
   :header-rows: 1

   * - stream
     - build
     - drained per cycle, single-retire queue
     - drained per cycle, now
     - stall cycles, single-retire queue
     - stall cycles, now
   * - results without sources, destinations over 15 registers
     - large
     - 1.00
     - 1.88
     - 1,085
     - 1
   * - half of the results read one register
     - large
     - 1.00
     - 1.47
     - 1,061
     - 0
   * - results without sources
     - small
     - 1.00
     - 1.17
     - 0
     - 0
   * - half of the results read one register
     - small
     - 0.99
     - 1.13
     - 1,141
     - 20

In the small build an instruction without MRF reads holds its dispatch
register for both of its beats, so the first stream offers little more than
one result beat a cycle there, and only while the two dispatch registers
hold instructions for different units. Two results a cycle come mostly from
instructions in two collectors, as in the second stream. The third stream runs two warps
with the same bank mapping whose instructions read three registers of the
bank they write, so that writes wait behind reads and a register is queued
twice. It is there for the ordering checks, not for throughput.

Timing at 2.5 ns
~~~~~~~~~~~~~~~~

Every signal that one unit sends to another leaves a flop of the sending
unit with no logic after it. Unit synthesis gives such an output 200 ps after
the clock and gives the receiving unit 1,800 ps from its input port to its
first flop. A ready of a valid/ready handshake is the one kind of signal that
may be computed in the cycle it is used. It gets 900 ps in the sending unit
and 1,100 ps in the receiving one. A registered input arrives 700 ps into the
cycle, so a ready that waits on one has only 200 ps, and every ready should
come from the sending unit's own flops. Every boundary keeps 500 ps of the
2,500 ps period for wires, so the two budgets of a boundary sum to at most
2,000 ps. Any other same-cycle signal needs its own row below, with its two
budgets, and an entry in ``same_cycle_ports`` of ``syn/constraints.sdc``.
There is none at present.

``syn/constraints.sdc`` applies the budgets by port name. A unit synthesized
on its own keeps its interfaces as ports such as ``exec.valid``, and a port
whose name holds a dot and ``ready`` is taken to be a ready. The SM's own
ports toward the L2 and the host get 500 ps on either side. The whole small
build is timed flat, and ``syn/sta.tcl`` reports the worst path of every
boundary listed in ``syn/crossings.txt``, 49 of them, each a direction
between two units. A boundary with no timed path fails the run. The
load-store unit's line request no longer runs through the L1's accept and
back in one cycle, because the L1's ``req_ready`` comes from its intake.

.. list-table::
   :header-rows: 1
   :widths: 18 18 28 18 18

   * - boundary
     - from, to
     - registered signals
     - same-cycle signals (send / receive ps)
     - cycles added by a boundary flop
   * - context (``aby_ctx_if``)
     - control to every unit, L1 and fetch to control
     - every signal
     - none
     - ``l1_writes_pending`` is raised from the cycle after a store or atomic is accepted and falls a cycle after the L1 drains. ``icache_idle`` is exact.
   * - launch (``aby_launch_if``)
     - control to fetch, scheduler, SIMT control, MRF and FP lanes, scheduler to control
     - every signal
     - none
     - none
   * - instruction buffer (``aby_ibuf_if``)
     - fetch to scheduler, scheduler to fetch
     - every signal
     - none
     - none for ``head`` and ``head_valid``, which are written with the next cycle's values. Fetch picks among the warps that were valid and active in the cycle before and drops a grant whose warp has left since, so a warp that joins the active pool starts fetching a cycle later
   * - issue (``aby_issue_if``)
     - scheduler to RFC
     - ``valid``, ``inst``
     - ``ready`` (900 / 1,100)
     - none
   * - operands (``aby_operand_if``)
     - RFC to MRF
     - ``valid``, ``inst``, ``hit``, ``data``
     - ``ready`` (900 / 1,100)
     - none
   * - execute (``aby_exec_if``), four ports
     - MRF to integer lanes, FP lanes, divider and load-store unit
     - ``valid``, ``inst``, ``beat``, ``a``, ``b``, ``c``
     - ``ready`` (900 / 1,100)
     - none
   * - write-back (``aby_wb_if``), four ports
     - integer lanes, FP lanes, divider and load-store unit to RFC
     - every signal but ``ready``
     - ``ready`` (900 / 1,100)
     - divider one cycle, from its output register
   * - completion (``aby_done_if``)
     - RFC to scheduler
     - every signal
     - none
     - none
   * - slots (``aby_slot_if``)
     - scheduler to RFC, RFC to scheduler
     - every signal but ``flush_ready``
     - ``flush_ready`` (900 / 1,100)
     - none
   * - MRF writes (``aby_mrfwr_if``), four ports
     - RFC (two ports), load-store unit and control to MRF
     - every signal but ``ready``
     - ``ready`` (900 / 1,100)
     - none
   * - write-queue busy (``aby_wq_if``)
     - MRF to scheduler
     - ``busy``
     - none
     - none
   * - load-store checks (``aby_lsu_sched_if``)
     - load-store unit to scheduler
     - every signal
     - none
     - none
   * - SIMT state (``aby_simt_if``)
     - SIMT control to scheduler
     - every signal
     - none
     - none
   * - control outcome (``aby_branch_if``)
     - integer lanes to SIMT control
     - every signal
     - none
     - none (the outcome leaves in the cycle after acceptance, even while stage 2 is held)
   * - redirect (``aby_redirect_if``)
     - SIMT control to fetch
     - every signal
     - none
     - none
   * - data memory (``aby_dmem_if``)
     - load-store unit to L1, L1 to load-store unit
     - every request and response signal, ``miss_valid``, ``miss_tag``
     - ``req_ready``, ``resp_ready`` (900 / 1,100)
     - request one cycle in the L1's intake, miss report one cycle after the request is taken from it
   * - instruction fill (``aby_ifill_if``)
     - fetch to L1, L1 to fetch
     - ``req_valid``, ``req_line`` and every response signal
     - ``req_ready`` (900 / 1,100)
     - request one cycle, each response beat one cycle
   * - fcsr (``aby_fcsr_if``)
     - FP lanes to divider, divider to FP lanes
     - every signal
     - none
     - rounding modes two cycles after the divider's beat 0 (one more cycle for FDIV and FSQRT), flags one cycle after write-back
   * - faults (``aby_fault_if``), four ports
     - scheduler, SIMT control, load-store unit and L1 to control
     - every signal
     - none
     - L1 bus faults one cycle
   * - counters (``aby_count_if``)
     - MRF, RFC, scheduler, L1 and load-store unit to control
     - every signal
     - none
     - L1 hits and misses one cycle
   * - debug (``aby_debug_if``)
     - control to MRF, fetch and SIMT control, and back
     - every signal
     - none
     - PC and masks one cycle after the selection

None of the added cycles is on a path that the scheduler times by a fixed
latency. A later miss report only marks its register long-latency a cycle
later, and its data still returns a full L2 round trip after it. The
divider's output register and its rounding-mode wait lengthen each division
by one and two cycles, and its write-back releases the scoreboard as before.

We count the rest of this section in gate levels from the RTL, not from
synthesis results. At the ASAP7 slow corner a 32-bit add (about 12 levels)
takes about 1.1 ns, so we take a path of more than about 22 levels, or one
that ends in a fan-out of thousands of loads, as failing at 2.5 ns.

.. list-table::
   :header-rows: 1
   :widths: 25 35 10 30

   * - path
     - logic on the path
     - levels
     - plan
   * - RFC source read into a collector
     - R1: slot select of the tags and filled masks, 6-bit compares beside the filled-mask cover check, entry change mask, then the 6-way select inside the slot and the OR of the slots into R2's data register. R2: its offer, hit and data registers straight onto ``aby_operand_if``
     - R1 about 22, with the kept entries driving about 6,000 mux inputs. R2 none
     - Built as the two-stage read with the data read as R1 moves. Adds one cycle from I to X for every instruction, and R2's outputs meet the 200 ps sending budget of a registered port.
   * - MRF ready to ``issue.ready``
     - ``operand.ready`` from the MRF's flops (free collectors, free dispatch registers, registered need of a waiting offer), R2 accept, R1 move, then ``issue.ready``
     - about 4 in the register path, about 6 in ``aby_mrf``
     - Built. A ready chain through the RFC, with 1,100 ps receiving and 900 ps sending budgets on its two ends. The collector need is off it because the MRF registers the need of a waiting offer (see Acceptance from R2).
   * - operand offer into the holders
     - ``operand.inst``, written-bit lookup (3,072 bits by warp and register), need for a collector, holder kind, then the valid, pending and age-order flops of the holder taken
     - about 18
     - Built. In an offer's first cycle the payload goes into both candidate holders, so the wide payload enables wait only for ``valid`` and the registered ready, not for the need.
   * - R-stage write-back into a write-queue port
     - registered merge and spill entries of R2, lowest entry, grant count over the flush walker, R2 lanes and W-stage ports (picked by the credits at the end), port field select, into the port registers
     - about 16
     - The port registers carry the push a cycle after its grant, and the push stage reads the entry then.
   * - W-stage result into a write-queue port
     - buffered result's warp against the slot owners and destination against the slot's tags, hit and kind, count of lower allocating ports, skip of candidates hit in the cycle (ranked from flops and the registered pins alongside), victim and its live threads and register by the one-hot entry, grant count, port field select, into the port registers and the buffer's read pointer
     - about 35, flops on both ends
     - Starts at the input buffers and ends at the port registers, so no port of another unit is on it. The credits (the write queue's readies) enter only at the final pick between the grants for one place and for two.
   * - Push stage into a write-queue port's data
     - registered slot, entry and beat, 6-way select inside the slot, OR of the slots, beat select, into the data register
     - about 9
     - Built. The data reaches the port one cycle after ``valid``, and every data write of W lands in the RFC one cycle late.
   * - MRF write row
     - oldest entry of the bank, 8-entry select, warp times rows per warp, row add, bank row mux, address pins of 32 macros
     - about 23, plus macro setup
     - Keep a table of each warp's base row (``WARPS`` x 8 flops), loaded when a kernel starts, or store the row in the queue entry when it is pushed, so that a retiring write needs no arithmetic.
   * - MRF read arbitration
     - write-queue search (18 sources against 8 entries), blocked and any-blocked, write-first, oldest-first among 18 requests, holder and source select, 18-way row mux, bank row mux, address pins
     - about 27
     - Done without a new stage. The bank winner's holder and source are an OR of the one-hot grants, and the counter events are registered and summed by an adder tree in the next cycle. ``make synth`` (large build) then gives ``aby_mrf`` a worst setup slack of +591 ps, on the path from ``operand.inst`` to ``operand.ready``, where it was -1,402 ps with the same-cycle counter sum. Those figures were taken with 500 ps of neighbouring logic on every port. Under the per-port boundary budgets, the first run with the dispatch flops (``make synth SYN_SMALL= SYN_LARGE=aby_mrf``, 922,551 cells) gave -653.3 ps, and all ten worst paths ran from the counter event flops through the adder tree to the ``count`` port, 15 to 18 cells deep. With the sums registered as well, the unit gives +24.5 ps (922,835 cells, 51,250 flops, 128 macros), and its worst paths run from the dispatch flops' warp bits to the ``exec`` ports, 3 cells deep.

   * - MRF read data to a unit operand
     - macro read data, match of the four bank returns against the picked holder, source and beat, 4-way OR, 2:1 select against the holder register, into the unit's dispatch flops
     - about 5, with the match from flops and the pick in parallel with the macro read
     - Built as a dispatch flop per unit, loaded in the cycle the last read returns. Every ``exec`` output leaves a flop and the unit has 1,800 ps before its first flop. Adds one cycle from C to X for every instruction.
   * - unit ``ready`` into the MRF
     - ``exec.ready``, load of the dispatch flops, order hold against a beat of the same warp in another unit's flops, then the valid flop, holder release and advance, the lock and the enables of the unit's dispatch flops (about 3,200 flops in the large build)
     - about 8, plus the enable fan-out
     - A ready on the MRF's receiving side (1,100 ps). The pick and the operand select start from flops only, so the ready reaches no select.
   * - redirect against the held guess
     - 48-way select of the head PC by ``redirect.warp``, 32-bit compare, held and occupancy check, then the warp's flush into the F1 and F2 kill selects and the fetch PC
     - about 18
     - Done without a new stage. The redirect comes from SIMT control's flops, and the keep decision reads the head PC that the buffer already presents.
   * - static guess at D
     - target add from a registered slot PC (``d_next_pc`` for slot 1, so no add sits in front of the decoder), control decision from ``is_ctrl``, steer select into the fetch PC and the squash of younger fetches
     - about 20
     - Done without a new stage. The guess uses the raw opcode and immediate, so only ``is_ctrl`` comes through the decoder's legality checks.
   * - control outcome to SIMT control
     - stage 1 taken bit and JALR target flops, lane masking, then the JALR group compare in the gather
     - about 18
     - Done without a new stage. The outcome leaves from the stage 1 flops, and the compare that used to follow stage 2 now follows stage 1.

Synthesis of the two-stage read (``make synth SYN_SMALL= SYN_LARGE=aby_rfc``,
large build) gave -1,959.2 ps, and with the push stage the unit missed by
724.3 ps (1,230,899 cells), with R2's registered hit entries reaching the
write-queue ports' valid and register fields through the victim ranks.

Under the boundary budgets every output of the RFC must come from a flop and
every input has 1,800 ps. The write-queue ports now leave from the push
registers on credits, each write-back port enters through its buffer, the
victim ranks take pins registered a cycle ahead, and ``done`` is a flop. An
intermediate build with those changes and with R2 still offering
combinationally gave -819.3 ps (794,833 cells, 77,111 flops). All ten worst
paths ran from the flush walker's slot register through R2's flush wait and
the hit-data read into ``operand.data``, 24 cells arriving at 1,019 ps
against the 200 ps that a registered port has. None of them started at a
write-back port or ended at a write-queue port. R2 now registers its offer,
hits and data, so that path ends at R2's data register.

One change was cheap and safe enough to make before measured figures. The
beat of a small-build read is ORed into the collector's row rather than
added, because rows per warp are a multiple of ``BEATS`` and a beat-0 row has
its low bits clear (``aby_mrf_arbiter_checker`` asserts the multiple). This keeps an
8-bit adder off the read arbitration path. The write queue's
own head selection (age matrix and 8-entry select, about 11 levels) is not
expected to fail.

The RFC data of each slot (six registers of 1,024 bits) sits in its own
module, ``aby_rfc_slot_data``, which holds the flops, one write path per
write-back port and an entry select for each read port. The large build has
seven read ports (five sources and the two write-queue ports) and the small
build five (three sources and the two write-queue ports). A read port of a
slot that is not selected returns zero, so ``aby_rfc`` combines the slots
with an OR. Synthesis keeps the module, so it maps one slot once, and a
source read is a 6-way select inside the slot followed by an OR of the slots.

Every data write lands a cycle after W from a register of its port, which
holds the entry, the threads and the lane data. A hit and an allocation of
one port share that register, because a port takes one result a cycle, so
an entry has four writers. At most one port writes an entry in a cycle
(``aby_rfc_tags_checker`` asserts it), and the entry's input is an AND-OR of
the four ports with the lane data repeated over the beats. Each thread of an
entry (32 flops) sits behind its own clock gate (``aby_clock_gate``), whose
enable is that thread's write, so the flops need no hold path.

The flush walker, the write-backs at R and the victims of the four write-back
ports never need more than the two write-queue ports in one cycle, so each
write-queue port reads the entry it sends, from the push stage's registers,
instead of every source having a read port of its own. The RFC takes
the bypass bit from the control unit a cycle late, which is safe because the
bit changes only while no CTA is resident, and the checker asserts that the
RFC is empty whenever the two differ.

Victims are chosen for all four write-back ports at once. Each slot lines up
its candidates (free entries from the FIFO pointer on, then valid ones), and
an allocating port takes the candidate whose rank is the number of
allocating ports of the same slot below it. A lower port that is refused for
want of a write-queue place keeps its candidate, so the port above it takes
the next one in that cycle. The grants then depend only on how many earlier
writers need a queue place, not on their victims.

Searches and picks in the L1 and the load-store unit are written so that
their depth grows with the logarithm of their width. A lowest-first pick (a
free MSHR, the MSHR to serve or to read, the coalescer's lead lane, the lowest
faulting lane, a free return tag) is a prefix OR that leaves the lowest set bit
as a one-hot vector, followed by an OR tree for each bit of its number. Where
several lanes can write one byte and the highest lane must win (the store line
image, a shared-memory pass), each byte is chosen by a tree of two-way selects
over the lanes, upper half first. Where at most one source can write a place
(a bank's row in a shared-memory pass, a word of the line in one atomic apply
pass, the ways and fill buffers released by freed MSHRs), the sources are
combined with OR trees. Written as a loop of conditional assignments, each of
these became a chain of one select per lane or per MSHR, 128 long for the
store image, and synthesis maps such a chain as it stands. The store line
image sits in a module of its own (``aby_l1d_store_line``), so that it is
mapped apart from the accept logic (``aby_l1d_accept``).

A shared-memory pass that reads for a later modify step (byte and halfword
stores, atomics) registers each bank's operand and byte strobes along with its
row. The modify step then has only the atomic operation or the byte merge
between the bank's read data and its write data.

The data-memory request is the boundary where a ready would otherwise wait on
the L1's own logic. A ready is due 900 ps into the cycle, and a registered
request arrives at 700 ps, which leaves 200 ps for anything between them. The
accept decision (tag and MSHR search, write-queue check, free MSHR) is far
longer, so it works on the intake's head register, and ``req_ready`` depends
on the spare alone. For the same reason an instruction fill takes a free MSHR
ahead of a load miss, so that ``ifill.req_ready`` depends only on
``ifill.req_valid`` and flops. Before the port budgets, when every port had
500 ps set aside for the neighbouring unit and the decision drove
``req_ready`` directly, the L1 with eight fill buffers gave +185.4 ps in
``make synth SYN_SMALL= SYN_LARGE=aby_l1d`` (685,793 cells, 46,108 flops, 39
macros). Its worst path was that decision, from ``req_line`` through the MSHR
line compares and the allocating miss into ``ifill.req_ready``, 38 cells deep.
With the intake and the budgets, the same run gives +25.7 ps (706,987 cells,
51,068 flops, 39 macros). Its worst path is the response register's flop to
``dmem.resp_valid``, and the worst path inside runs 31 cells from
``dmem.resp_ready`` into the MSHRs' installed bits with +60.9 ps.

The fetch pick in F1 is written for depth. The synthesis flow maps without
restructuring, so a priority loop over 48 warps stays a ripple of about 20
gates. Each bank's round-robin arbiter therefore finds its winner with one
add over the doubled request vector (the requests above the last grant below
all requests), which the adder mapping builds as a carry tree. The picked
warp's PC and the tags of the looked-up set are read through AND-OR selects
on the one-hot grant and the decoded set, and the halt request gates the
arbiter's enable rather than every warp's eligibility. This took the large
``aby_fetch`` from -568.5 ps to +214.1 ps (``make synth SYN_SMALL=
SYN_LARGE=aby_fetch``). Its worst path then ran from a warp's ``warp_valid`` through
the pick, the tag compare and the hit into that warp's ``inflight`` count,
45 cells deep. The static guess put the refill priority in front of the
pick and the guess bookkeeping after the hit, and the same run then gave
-570.5 ps on a 68-cell path from ``warp_valid`` into ``guess_fetched``.

We took both back out of the cycle's path without moving a latency. Each
arbiter finds the round-robin winner among the refills and among all
requests side by side, from the one pointer, and picks between the two after
the carry trees, so the OR over the refill requests no longer feeds the add.
The in-flight count and ``guess_fetched`` of every warp are worked out from
flops and the D stage alone, and the cycle's hit enters each of them only at
a final select (``picked``). The grant order is the one the single arbiter
gave, and ``aby_fetch_checker`` still asserts that a refill goes first.
``make synth SYN_SMALL= SYN_LARGE=aby_fetch`` now gives +115.0 ps (172,113
cells, 18,152 flops, 16 macros). The worst path again runs from a warp's
``warp_valid`` through the pick and the tag compare, and then through the
miss and the fill-table match into that warp's ``wait_fill``, 49 cells deep.
The guess bookkeeping is not among its ten worst endpoints.
