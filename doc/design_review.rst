Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. Each row below is a fault
they showed with a concrete case, the fix now in the design, and the test or
run that covers it. A second reading of the plan later added the rows S1 to
S6, and the review of later changes below added the rows L1 to L10. Where a covering run is not measured yet or a covering test fails, the
README's known-issues list carries it.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - R1
     - An older shared load of a warp allocates the RFC entry that a younger ``ADDI x5, x5, 1`` matched at R, so the ADDI's result lands in the entry now tagged x9 and x5's new value is lost.
     - critical
     - Destinations are matched at write-back against the tags as they are then. Two allocations in one cycle take different victims.
     - ``dv/unit/regpath`` out-of-order completion across units; top-level random programs (``random_N``)
   * - R2
     - A store to a line with a load miss in flight, then a load of the stored word, returns the value from before the store when the fill installs old data.
     - critical
     - A store or atomic that finds an MSHR for its line marks it no-install and closes it to merges.
     - ``dv/unit/l1d`` load miss, store, load of the same word with a delayed read; top-level ``same_line``
   * - R3
     - A global AMO that reads with one ID and writes exclusively with another never pairs in the slave's monitor, and the histogram hangs. A slave without a monitor would apply each retry again.
     - critical
     - The exclusive write uses the read's ID, address, size and length. OKAY to the exclusive read is a bus error, OKAY to the exclusive write retries.
     - ``dv/unit/l1d`` atomics with forced exclusive failures and with a slave without a monitor; top-level ``histogram_excl`` and ``amo_no_monitor``
   * - R4
     - The second of two queued bitonic stages starts while the first still writes the array, and its start invalidates the caches under it.
     - major
     - Kernels run in queue order, each starting when the previous one is done, with the caches invalidated then.
     - ``dv/unit/ctrl`` queued kernels in order; top-level ``bitonic`` as ten queued kernels
   * - R5
     - A fixed register chunk per warp caps the small build at 16 registers a warp and leaves 15 usable registers at 48 warps in the large build.
     - critical
     - The MRF is carved into equal per-warp ranges at kernel start, up to 64 registers a warp.
     - ``dv/unit/ctrl`` carve-out at 64 registers (both builds) and 48 warps of 20 registers; top-level ``regs_max`` and ``warps48``
   * - R6
     - A descriptor whose CTA can never fit blocks the dispatcher forever.
     - major
     - Such a descriptor is refused at launch with a reason and is never queued.
     - ``dv/unit/ctrl`` every refusal reason followed by a valid launch; top-level ``launch_refusals``
   * - R7
     - A CTA killed by a fault is freed while its warps still have a divide, a queued eviction and a load miss in flight, and the late writes land in the next CTA's registers.
     - critical
     - A killed CTA's RFC slots are dropped, late results are discarded, and its slots are freed only when none of its warps has an unfinished instruction or a write-queue entry. Warp exit uses the same condition.
     - ``dv/unit/sched`` exit and kill only after drain; top-level ``fault_barrier``
   * - R8
     - Load data reaches the MRF on a path separate from RFC write-backs and lands before an older write-back of the same register when a warp is demoted with a load in flight.
     - major
     - Every MRF write goes through one write queue that keeps the order of writes to each register and that reads search.
     - ``dv/unit/regpath`` demotion with a load in flight to a dirty entry, full and partial masks; top-level ``demote_inflight``
   * - R9
     - Byte and halfword stores meet shared-memory banks and L1 columns without a write mask.
     - major
     - They are read-modify-write in shared memory, and such a store that hits the L1 invalidates the line.
     - ``dv/unit/lsu`` byte and halfword stores to shared memory; ``dv/unit/l1d`` byte stores that hit
   * - R10
     - Two older warps cover each other's stalls under greedy-then-oldest, and a younger ready warp never issues.
     - major
     - A ready warp that has not issued for 64 cycles goes first.
     - ``dv/unit/sched`` issue-bound assertion, starvation case and a rarely free issue slot; top-level ``issue_starve``; the bound checker runs in every top-level test; ``make formal`` proves the issue bound at 4 warps
   * - B1
     - SGEMM with a large register tile under write-allocate FIFO misses on every accumulator, so MRF traffic barely falls and the banks leave no room for 85% FMA issue.
     - critical
     - An FMA whose addend is its destination and that missed at R writes the MRF without allocating. The suite's SGEMM uses a small tile with DEAD hints.
     - target 1 and target 3 runs of ``make measure`` (both missed, see the known issues)
   * - B2
     - Four collectors held three cycles each carry at most 1.33 instructions a cycle, below what dual issue at 85% FMA needs.
     - critical
     - Instructions whose sources are all RFC hits, x0, immediates or unwritten registers go to dispatch without a collector when no older instruction of their warp holds one.
     - target 3 run of ``make measure`` (missed, see the known issues), whose collector probe prints each collector's hold phases and the collector offers R2 made and had refused
   * - B3
     - The L1 array takes a cycle for every R beat, so fills and replays cap the fill rate at 25.6 bytes a cycle, below the 32 the MSHRs are sized for.
     - major
     - Line fill buffers (eight in the large build, four in the small build) write a whole line in one cycle and serve its merged requests.
     - ``dv/unit/l1d`` streaming loads at 200-cycle latency, whole-stream and sustained bytes per cycle reported and the sustained rate asserted (31.9 sustained in the large build, R never stalled by the L1)
   * - B4
     - Fetch of two instructions a cycle for one warp is below the 1.6 a cycle that the dual-issue SGEMM loop needs. No failure was shown.
     - minor
     - Fetch serves two warps a cycle from two I-cache data banks.
     - target 3 run of ``make measure`` (missed, see the known issues); fetch-starved slots are not counted
   * - P1
     - With single issue an RV32F SGEMM loop is at most 69% FMAs, so 85% FMA issue is out of reach.
     - critical
     - The large build issues two instructions a cycle, at most one to the FP lanes.
     - target 3 run of ``make measure`` (missed, see the known issues)
   * - S1
     - With an active limit of 8, eight active warps spin on a shared-memory flag that a ninth, pending and ready, will set. None of them is ever demoted, so the CTA hangs.
     - major
     - A pending warp that has been ready for a fixed time while the pool is full causes the longest-active warp to be demoted, and promotion goes by waiting time.
     - ``dv/unit/sched`` nine spinning warps at limit 8 and a slowly draining victim; top-level ``spin_wait`` and ``force_slow``
   * - S2
     - A loop inside SSY and SYNC where lane k runs k+1 iterations pushes one entry per iteration and overflows the 16-entry stack.
     - major
     - A divergent backward branch pushes the taken lanes and runs the fall-through lanes first, which pop the entry at the SYNC.
     - ``dv/unit/simt`` divergent loops with per-lane trip counts 1 to 32; top-level ``loop_trips``
   * - S3
     - A load after FENCE merges into an MSHR whose read was served before the fence and returns old data, and the fence does not wait for the warp's older loads.
     - major
     - FENCE waits for the warp's older loads and for the acknowledgement of older writes, and closes every MSHR in flight to merges when it invalidates the L1.
     - ``dv/unit/l1d`` fence with misses in flight; ``dv/unit/lsu`` fence after older loads
   * - S4
     - Four loads take the four fill buffers with their first beats, and the next beat belongs to an atomic's read, which has no reserved way. R stalls, and the beats that would free a buffer are behind it.
     - major
     - A read without a reserved way reserves storage for its whole line before its address is sent.
     - ``dv/unit/l1d`` interleaved beats with an atomic outstanding
   * - S5
     - An FMUL result hits the oldest RFC entry in the cycle that an ADDI of the same warp allocates that entry as its FIFO victim, so the FMUL result is lost.
     - major
     - Entries written in the same cycle, and in the small build entries whose second beat is still to come, are not eligible as victims.
     - ``dv/unit/regpath`` same-cycle hit and allocation
   * - S6
     - The FP flags and the dynamic rounding mode have no owner, and a read of ``fflags`` can issue before an older FDIV sets DZ.
     - major
     - Each thread has its own ``fcsr`` in the FP unit, cleared at launch. Dynamic rounding uses the thread's ``frm``, and CSR instructions wait until the warp has nothing in flight.
     - ``dv/unit/fpu`` per-thread rounding and flags; ``dv/unit/sched`` CSR serialization

Later changes
-------------

Four later changes went through the same kind of review before they were
merged: the write queue retiring one write per logical bank a cycle, several
global atomic sequences in flight, the exact short-latency count with
independent forced demotions, and queued direct R beats in the L1. The
reviewer also read the small build's SFU beat overlap and found it sound.
The rows below are the faults shown, with the rows of the L1 changes last
among L1 to L10. Rows L11 to L20 come from the reviews of RFC entries that
hold part of a register (L11 to L14), the scheduler's registered ready set
and its rule that forces a demotion only when the pool has stopped turning
over (L15 to L17), and a collector hand-off to the dispatch registers (L18 to
L20). The hand-off was built and measured with each fault fixed, then left
out of the design because it did not raise the FMA issue rate. Row L21 is a
fault that the proof of the promotion bound found in the scheduler itself.
Rows L22 to L29 come from the review of a plan to read the RFC's source data
in the cycle after R, for timing. The plan was not built, so none of these
faults is in the design, and a later version of the plan must carry each fix
and its test.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - L1
     - With the queue under half full, a collector waits on a queued write to bank 2 while other collectors keep bank 2 busy with reads, so the write never leaves and the warp stalls.
     - major
     - Writes go first while any read waits on the queue, as well as when the queue is over half full.
     - ``dv/unit/regpath`` streams where half the results read a queued register; ``aby_mrf_arbiter_checker`` asserts the priority rule
   * - L2
     - Two results of one warp reach W in one cycle, and the allocation of one picks the entry that the other hits as its victim, so the hit lands in an entry being re-tagged.
     - critical
     - None needed. Entries written in the same cycle are never victims (row S5), so the hit and the allocation never share an entry.
     - ``dv/unit/regpath`` same-cycle hit and allocation
   * - L3
     - Small build: a write of a warp register leaves the queue after its first row and a read or a second write takes the bank while the second row is still to be written.
     - major
     - None needed. Each queue entry is one beat, one row, so the second row stays queued, searched by reads, and takes its own bank cycle.
     - ``dv/unit/regpath`` on the small build; ``aby_mrf_wq_checker`` per-register order
   * - L4
     - The scheduler cannot tell at issue whether a load is shared or global. Counting it as long lets a demotion free the slot before a shared result writes it, and counting it as short keeps a demoting warp waiting on a global load.
     - critical
     - A memory instruction counts as short-latency until the load-store unit's address check reports whether it will write through write-back, and the scheduler's checker keeps its own count and compares.
     - ``dv/unit/sched`` mixed phase; top-level ``demote_shared``
   * - L5
     - With forced demotions independent of each other, one ready pending warp forces out a new active warp every cycle while the first victim drains, and the pool churns.
     - major
     - A forced demotion starts only while starved warps outnumber demoting warps, and a warp can be forced out only after 64 cycles in the pool.
     - ``dv/unit/sched`` crowd phase (at least eight instructions per promotion); top-level ``warps48_limit2``
   * - L6
     - Small build: the beat 0 result of an FDIV allocates an RFC entry, six independent ALU results make it the FIFO victim before beat 1 arrives, and its stale upper lanes are written back.
     - critical
     - None needed. Entries whose second beat is still to come are not eligible as victims (row S5).
     - ``dv/unit/regpath`` small build; top-level random programs with divides on the small build
   * - L7
     - ``AMOADD.W x6, x7, (a)`` then ``SW x8, 0(a)``: the store is sent once the exclusive read is in, the L2 performs it ahead of the exclusive write on the other ID, and the retried atomic leaves x8 + x7 in memory and returns x8. A younger load of the line that merges into the atomic's MSHR reads the value from before the atomic.
     - critical
     - None needed. The atomic's MSHR stays valid until its old values are returned after EXOKAY, the store queue holds a store while any MSHR of its line is valid, a younger load of the line waits at the request head, and the atomic's MSHR is no-install and takes no merges. Requests are accepted in order, so a load behind an atomic waiting for a slot waits too.
     - ``dv/unit/l1d`` AMO then SW and AMO then LW of one word from four warps, with the L2 holding exclusive writes back while later stores pass them, and a load behind an atomic waiting for a slot; top-level ``amo_order`` and ``amo_order_excl``
   * - L8
     - Slot 1 is freed when its exclusive write is sent and takes an atomic of line Y on the same ID. An OKAY for the first write then loses the add or retries on line Y, and a retry after the old value went back returns a second old value, so an AMOCAS lock is taken twice.
     - critical
     - None needed. A slot keeps its MSHR, ID, operands and line until B, and its old values go to the load-store unit only after EXOKAY. ``aby_l1d_atomic_checker`` asserts that every exclusive B belongs to exactly one waiting slot.
     - ``dv/unit/l1d`` histogram with every third exclusive write failed, failures aimed at cycles where another slot returns its values, AMOCAS spin lock with stores to its line, and a check that no atomic is answered while an exclusive write of its line is unacknowledged; top-level ``amocas_lock``
   * - L9
     - A load of X finds every fill buffer busy, so its beats queue. RLAST arrives, MSHR 17 is freed, a store to X + 4 goes to the L2 only, and the queue then makes X valid with the data from before the store. A fence, an atomic or a second miss of X can do the same, the last one leaving X in two ways.
     - critical
     - None needed. A direct line's MSHR is complete and installed only when its last queued beat is written, so the MSHR, its reserved way and its no-install flag are kept until then, and the line is made valid only if no-install is still clear.
     - ``dv/unit/l1d`` six lines read at once with a store, fence or atomic reaching a line whose beats are queued, then loads of it; assertion that no line is valid in two ways (``aby_l1d_mshr_checker``)
   * - L10
     - Hitting reads of a warp spinning on a flag take the array port in every cycle, so a partly filled direct queue is never written, its lines never complete, and a full queue stops R for every fill.
     - major
     - The queue takes the port ahead of installs, store hits and reads once its head beat has waited 16 cycles. It gets no priority at half full, because that slowed streaming loads. ``aby_l1d_fill_checker`` asserts that every queued beat is written within 136 cycles.
     - ``dv/unit/l1d`` spin on a hitting line with every fill buffer taken
   * - L11
     - A younger DEAD or global load of warp w in one R lane frees or drops an RFC entry that an older instruction of w, held in the other lane (merge or no free collector), still has to read, so the older one reads the stale MRF value. Two lanes of one warp can also push the same merging entry twice.
     - critical
     - A lane loaded while the other lane holds an unfired instruction of its warp (``r_behind``) neither fires nor makes an R-stage write-back until that instruction fires. ``aby_rfc_checker`` asserts it.
     - ``dv/unit/regpath`` random streams with partial masks and DEAD hints on the large build, with the coherence checker; top-level random programs on the large build
   * - L12
     - A three-register DEAD frees three entries at R while four results of the same warp hit or allocate at W, so an allocation finds no victim.
     - critical
     - Entries freed by DEAD are not held back from victims. An allocation may take one in the same cycle and wins over the clear, and the elided counter counts only frees that no allocation took. Each R lane holds back one entry, so four allocations and two lanes always leave a victim, which ``aby_rfc_checker`` asserts.
     - ``dv/unit/regpath`` random streams (DEAD of three registers, four ports), both builds
   * - L13
     - Small build: a merge at R pushes only one of the register's two rows while the flush walker holds a port, and the source then reads stale threads from the other row.
     - major
     - An R-stage write-back, like an eviction and the flush walker, pushes both rows in one cycle on both queue ports, and waits at R with its entry held back until both ports are free.
     - ``dv/unit/regpath`` small build, directed partial-entry case and random streams
   * - L14
     - The elided-writes counter would count entries freed at DEAD while the interface document still defined it as all-dead victims.
     - minor
     - The interface document's counter table defines elided writes as RFC entries dropped without a write-back because a DEAD hint has left none of their threads live.
     - ``dv/unit/regpath`` directed partial-entry case, which checks the counter against the expected frees
   * - L15
     - A CTA is killed while a non-greedy ready warp of another CTA sits at the edge of the issue bound. A guard that stops the oldest and overdue pickers whenever any registered ready warp is killed costs that warp one counted cycle per kill, and without a kill term in the registered set it would stop them for the whole drain of the killed CTA.
     - major
     - The registered ready set is loaded from the full ready condition, which already excludes killed warps, so a killed warp leaves it one cycle after the kill. Only the chosen warp is checked against ``warp_killed``, and a killed winner drops that slot's pick for the cycle. The winner was ahead of the waiting warp anyway and leaves the active pool in the next cycle, so the bound T + A - 1 still holds, and ``aby_sched_checker`` asserted that a registered ready warp is still ready unless it was killed in that cycle. The registered set has since been replaced by pickers that work on the same-cycle ready bits, which exclude a killed warp, so the case cannot arise.
     - ``make formal`` task ``sched:issue`` (issue bound by k-induction, with ``warp_killed`` rising in the cycle of ``kill_valid`` as the control unit drives it); ``dv/unit/sched`` kills under traffic on both builds
   * - L16
     - A forced demotion is due while a warp was promoted less than T cycles ago, so none starts. The promotion-bound text named only cycles in which every active warp is younger than T as the scheduler's own, so a reader taking "due" to include the time since the last promotion would leave up to 63 cycles per promotion out of the count.
     - minor
     - The specification defines "due" from the starved and demoting counts alone and counts such cycles in the T(W + 1) term, at most T per promotion. The checker already tests a due demotion from those counts only.
     - ``dv/unit/sched`` and every top-level run with the promotion-bound assertion of ``aby_sched_checker``
   * - L17
     - Starved warps u1 and u2 get forced demotions of v1 (slow, a store behind an L1 atomic) and v2 (clean). v2's place goes to u1, which has been ready longest, and u2 waits for v1. The text said a slow victim delays only the warp it was started for, and that a starved warp waits only for the next promotion.
     - minor
     - Text only. Places go by ready age, so a slow victim delays the starved warp that is last in ready age, and a starved warp waits for one promotion per warp ready longer than it, plus its own. These waits are drain cycles and outside the bound.
     - Document only
   * - L18
     - A collector's hand-off into a dispatch register that is releasing, and a collector counted free in its release cycle, put the free-collector check at R behind the units' ``ready``. The path from aby_mrf's FP offer through aby_fpu's ``ready``, the hand-off grant and the free-collector count to ``issue.ready`` reaches about 22 levels before the scheduler, and no unit-by-unit synthesis run times it.
     - timing
     - No fix needed in the design, because the hand-off was not adopted. When it is built, each issue lane gets a two-entry dispatch buffer, a collector hands off only into an entry that was free at the start of the cycle, and a collector counts as free only when empty or handing off, so the decision uses flops only.
     - None; the withdrawn version was checked by its own ``aby_mrf_checker`` assertions (a hand-off only into an entry that was free and takes no instruction from R that cycle) in the msgemm4x4 and msgemm4x4_small measurement runs
   * - L19
     - A handed-off DIV waits in lane 0's only dispatch register for the divider, and a younger FMADD of its warp is handed off into lane 1's, so every all-hit instruction of either lane waits at R for the whole divide. In the small build a load handed off behind 32 shared-memory replays blocks the single dispatch register.
     - major
     - No fix needed in the design, because the hand-off was not adopted. When it is built, a collector hands off only when no older instruction of its warp is in any holder and its unit did not refuse an offer in the previous cycle, and the second entry of each lane's buffer keeps the lane open for all-hit instructions.
     - None; the directed regpath case comparing issue cycles under a busy divider and under shared-memory replays was not written
   * - L20
     - After the hand-off a dispatch register can hold an instruction that read the MRF while an older instruction of its warp holds a collector, which the Register path text (rule 6) excluded, so a test written from the specification would fail on a correct design.
     - minor
     - No change, because the hand-off was not adopted and the Register path text still describes the design. A later hand-off must add the dispatch buffers, the hand-off conditions and the narrower reading of rule 6 to that section in the same change.
     - Document only
   * - L21
     - A warp without an RFC slot reaches a barrier in the cycle in which a debug halt flushes the active pool. It goes to pending and starts a demotion in the same cycle, so it stays marked demoting while pending. After the resume it waits at its barrier, the forced-demotion rule counts it against the starved warps, and one starved warp is never given a place while the active warps spin.
     - major
     - No demotion starts during the halt flush, which moves every active warp to pending anyway.
     - ``make formal`` task ``sched:progress`` (``demoting_is_active`` and ``promote_within_bound`` by k-induction); ``aby_sched_checker`` asserts in every test that a demoting warp is active
   * - L22
     - An FMADD with three RFC hits waits at R while four results of its warp reach write-back. If the exclusion of hit entries from victim choice follows the lane's fire signal, whether the FMADD fires sets the FP port's victim, which sets the FPU's ready and so whether the FMADD fires. No value is stable, and lint and elaboration report a loop.
     - critical
     - Exclude the hit entries of every lane that offers an instruction (``operand.valid``), whether or not it is taken.
     - ``make lint`` and ``make elab``, and regpath cases with a hitting FP or ALU instruction at R while its warp's results allocate
   * - L23
     - An instruction whose sources all hit is placed in a collector behind an older collector of its warp. The collector has nothing to read from the MRF, so it dispatches in the cycle after its accept with the previous occupant's operands, before the RFC data arrives.
     - critical
     - A capture bit on every holder, collectors included, gates dispatch.
     - regpath case alternating MRF-reading and all-hit instructions of one warp, and an ``aby_mrf_checker`` assertion on every holder
   * - L24
     - Each dispatch register can take an instruction only every second cycle (every third in the small build), so the regpath write stream under bypass falls from 1.89 to at most 1.0 writes a cycle.
     - major
     - Two dispatch registers per issue lane, or a capture register in front of the one there is.
     - regpath throughput limits and ``make measure``
   * - L25
     - The coherence proof's holder value property fails in the capture cycle, and no lemma covers an entry invalidated between the select and the read.
     - major
     - The coherence harness now compares every dispatched operand at the unit ports with a shadow of the tracked thread's latest write, so it has no holder value property and needs no lemma for the capture cycle.
     - ``make formal`` tasks ``mrfpath:facts`` and ``mrfpath:prove`` (the MRF part, without a bound), ``rfcpath:facts`` (the RFC part's control facts, without a bound), ``rfcpath:bmc`` (the RFC part to 6 cycles) and ``regpath:bmc`` (the whole path to 7 cycles); ``rfcpath:prove`` proved the RFC part's values without a bound before the RFC's input buffers and credit ports and is not closed on the current RTL; ``aby_mrf_coherence_checker`` in every top-level test
   * - L26
     - A port that had no victim is held for one cycle, but in that cycle it can still be refused for want of a write-queue place, so the shortage returns.
     - minor
     - Keep the hold until the port's result is taken.
     - regpath case with the flush walker and a merge taking the write-queue ports
   * - L27
     - The victim budget counts two firing lanes of one slot, which cannot occur, so the directed test written from it cannot be built. The real worst case is one lane holding back four entries (an AMOCAS with three hits and its destination) plus one from the waiting lane.
     - minor
     - Restate the budget and test it with FMADD and AMOCAS cases.
     - regpath directed cases and a cover point
   * - L28
     - The registered source select keeps its value after the read, so the read tree and operand bus keep switching, and it is control state without a reset.
     - minor
     - Clear the select when the lane does not fire, and reset it.
     - checker assertion and a reset under traffic
   * - L29
     - The interface text still says that operand data travels with the handshake.
     - minor
     - State the exception once in the interface document.
     - Document only

Second review of the architecture
---------------------------------

A reviewer who had no part in the changes read the revised plan (pipelined
load-store unit, two-stage RFC read, static buffer fill, lazy barrier
demotion, the SGEMM variants that carry the targets, layout sizes) against
the measured results. Rows D2 and D4, which concern the RFC's read, are in
the two-stage RFC read section below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - D1
     - One SGEMM of at most 20 registers cannot carry every target. A 2 x 2 tile has 4 FMAs against about 4.75 other instructions a k step, so FMA issue stays under 84% before any stall, and a 2 x 3 tile saves at most about 42% of MRF writes.
     - critical
     - The suite's SGEMM (``msgemm``) fits 48 warps and carries targets 1 and 2. A 4 x 4 register-tiled variant (``msgemm4x4``) carries target 3, and the README gives every target's figures for both.
     - ``make measure`` on ``msgemm`` and ``msgemm4x4`` in both builds, with the FP-slot idle-reason table of the testbench probe
   * - D3
     - A histogram with 16-warp CTAs at an active limit of 8. Warps A0 to A7 wait at BAR and hold every place in the active pool. A8 to A15 are pending with empty buffers, so none of them is ready, no waiter is demoted for them and the barrier never releases.
     - critical
     - A barrier waiter keeps its place and RFC slot until a pending warp whose promotion condition holds (no long-latency register, barrier or fence to wait on) finds the pool full. One waiter is then demoted for each such warp, longest active first. The buffer is not part of the condition, and a promoted warp starts fetching in the cycle it becomes active.
     - ``dv/unit/sched`` phases ``wide_barrier`` (CTAs of twice the default limit, a barrier every 16 instructions) and ``wide_barrier_limit2``, which fail if the pool stays full of barrier waiters for 8 cycles while a pending warp could run, and ``wide_barrier_all``, which fails if a waiter is demoted with room in the pool; ``make formal`` tasks ``sched:pool`` (``barrier_demotion_has_demand``) and ``sched:progress`` (``barrier_makes_room`` and the promotion bound with ``bar_wait`` free and pending buffers empty); top-level cases ``barrier_rounds`` (limit 2, both builds), ``barrier_rounds_limit8`` (large) and ``barrier_rounds_limit4`` (small), CTAs larger than the active limit meeting at a barrier in many rounds
   * - D5
     - The small build is far over a million cells, and at about 18 GB per 60,000 cells it cannot be routed whole on a 24 GB machine.
     - major
     - The small build is attempted whole and the stage it reached is recorded, then the whole SM goes through at reduced parameters and the large build unit by unit, as the README states.
     - ``make pnr PNR_BUILD=small`` and ``make pnr-table``; the whole small build reached the end of synthesis (2,408,503 cells) and no layout stage

Load-store pipeline
-------------------

The plan that turned the load-store unit into a pipeline (fixed check
latency, a shared queue and a global queue, FENCE and kill rules) was
reviewed before it was built. Rows Q1 to Q5 are the faults shown.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - Q1
     - Q's flag that counts a CTA as killed between its fault and ``kill_valid`` is set again by a fault of a warp whose CTA is already killed. No second ``kill_valid`` comes, so the next CTA in that slot has every memory access dropped.
     - critical
     - The flag is set only while the faulting warp is not killed, and it is also cleared at ``kernel_start``. ``aby_lsu_agen_checker`` asserts that a flagged CTA gets its ``kill_valid`` within one kill per CTA slot.
     - ``dv/unit/lsu`` phase in which every warp of a CTA faults at one load, some after the kill, followed by accesses of the same CTA slot that must all be performed
   * - Q2
     - The text let P plan a pass into the modify-write cycle of a byte store or atomic, so a 32-lane AMOADD on one word would read the word while the previous lane's sum is written, and lose that sum.
     - major
     - P plans nothing in the cycle in which B reads for such a pass. The design already did this, and the text now says so.
     - ``dv/unit/lsu`` 32-lane atomics on one word with each lane's old value, SB then LW of the same word and SB then another word of its bank back to back; ``aby_lsu_smem_checker`` asserts that no bank pass meets a modify write
   * - Q3
     - 32 return tags cap unit-stride streaming at 4 KB in flight, about 20.5 bytes a cycle at a 200-cycle L2, below what the L1's 64 MSHRs are sized for.
     - major
     - 64 return tags.
     - ``make measure`` (SAXPY and SGEMM figures); no SM-level streaming figure is measured yet
   * - Q4
     - Acceptance reserves a global-queue place and a tag for every instruction in G, so global atomics that hold the L1's head also hold back shared accesses and their checks. The plan claimed the queues were independent.
     - major
     - The claims are narrowed: the specification states that acceptance can wait for global places and tags and gives the histogram example. No place after Q for untagged instructions was added.
     - ``dv/unit/lsu`` kill phase, which holds the global queue full while shared accesses wait; no histogram measurement of the acceptance delay yet
   * - Q5
     - The boundary text kept the old rule that a warp issues nothing behind an unchecked memory instruction, against the revised architecture.
     - minor
     - The boundary text states the revised rule, and that results issued behind a faulting check belong to a killed CTA and are not compared.
     - Document only here; the scheduler's tests cover issue behind an unchecked load

Two-stage RFC read
------------------

The RFC's R stage was split into R1 (tag match) and R2 (data read and
R-stage actions) to meet the clock. The second architecture review found
rows D2 and D4 in that plan, and the review of the detailed plan found rows
V1 to V3. The fixes of rows L22 to L29 are carried as
follows: the victim exclusion uses R2's registered pins, so no loop runs
through a lane's fire (L22), operand data still travels with the handshake
into the collectors and dispatch registers, so no holder dispatches before
its data arrives and each dispatch register still takes one instruction a
cycle (L23, L24, L29), and R2's read selects are zero outside its first
offered cycle (L28).

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - D2
     - Warp 5's FMA matches f1 in entry 0 at R1 and then waits in R2 for a collector. An older FLW of the warp reaches W, takes entry 0 as its FIFO victim, and the FMA later reads the FLW's value. A held global load can likewise drop an entry that has since been given to another register.
     - critical
     - Every R2 action on an entry (data read, DEAD hint, a load's removal) happens in R2's first offered cycle, and the data is held in the lane until a collector takes it. R2's pushes come before that cycle, and the entries R1 matched are pinned until it ends, so they are never victims. R1's registered entries drop any entry allocated or cleared in R1's own cycle. ``aby_rfc_rstage_checker`` asserts that every hit R2 reads still holds its source.
     - ``dv/unit/regpath`` directed case ``directed_held_read`` (FMA held in R2 by four busy collectors while a shared load of its warp allocates over its hit entry); random streams on both builds; ``rfcpath:prove`` before the RFC's input buffers (not closed on the current RTL)
   * - D4
     - Warp 2's shared FLW, delayed by a replay, and ``ADDI x11, x11, 64`` reach W in one cycle. The ADDI hits entry 0, the FLW misses and takes entry 0 as its victim, and the increment is lost.
     - critical
     - A W-stage victim is never an entry that another write of the same cycle hits, nor one pinned by R2, and two allocations in one slot take candidates of different rank. ``aby_rfc_checker`` asserts both exclusions.
     - ``dv/unit/regpath`` directed case ``directed_hit_alloc`` (a hit on the FIFO head and a shared load's allocation in the same slot in one cycle); ``rfcpath:bmc_guided``, which fails at step 10 on a copy with the hit exclusion removed
   * - V1
     - Warp K is killed while its ADD waits in R2 and its ``DEAD f1`` waits in R1. Slot 2 is dropped and given to the slotless warp w2, whose FADD allocates f1 in entry 0. When the ADD is accepted, the DEAD leaves R1, matches slot 2 and frees w2's only copy of f1.
     - critical
     - None needed in the design, but the plan did not say it. R1 matches only when the slot's owner is the instruction's warp and no flush runs on the slot, a drop clears R2's registered entries, and R1's registered entries drop every entry cleared in its cycle. ``aby_rfc_rstage_checker`` asserts that R2 acts only on a slot its warp owns.
     - ``dv/unit/regpath`` directed case ``directed_kill_reuse`` (a warp killed with its ADD held in R2 and its DEAD of x1 in R1, the slot then given to another warp, whose result allocates x1 before the DEAD leaves R1), both builds; the kill phase on both builds, with the ownership assertion
   * - V2
     - The architecture put every R2 push in R2's first cycle, while the plan makes one push a cycle before the first offered cycle, so a test written from the architecture expects the wrong issue-to-X time for an instruction with two merging sources.
     - minor
     - The specification's two-stage read section and timing table say that the pushes come first, one a cycle, with the entries pinned through them, and that the read and the other actions happen in the first offered cycle.
     - Document only; ``aby_rfc_rstage_checker`` asserts that no push or action follows the first offered cycle
   * - V3
     - The victim budget counted three source pins and a load's destination, four entries that no instruction pins, as in row L27.
     - minor
     - Restated: an instruction pins at most three entries (FMADD, AMO or AMOCAS, three-register DEAD), so four allocations in one slot can leave one port waiting for the pins to end. ``aby_rfc_checker`` allows a port without a victim only while its slot holds pins.
     - ``dv/unit/regpath`` directed case ``directed_pinned_wait`` (an FADD with one merged and two hit sources pins three of six entries in R2 while four results of its warp allocate, so one port waits), both builds; random streams with FMADD, DEAD of three registers and four ports, both builds, with the no-victim assertion

RFC push stage
--------------

The W stage's write-queue pushes were given a registered push stage, which
sends each push's data a cycle after its grant and writes allocations into
the RFC a cycle late. The review of that plan found rows W1 to W4.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - W1
     - The worst path was 87 cells (about 51 ps a cell). Moving only the data to the push stage takes off the slot's entry select, the OR of the slots and the port select, about 450 ps. The register, mask and grant of a push stay in the W cycle behind the port's slot and tag match, its rank among the allocating ports and the skip of candidates hit in the same cycle, so about -1,100 ps would remain.
     - major
     - Partly done. The victim candidates are ranked from flops in parallel with the match, and the victim's register and live threads come from the one-hot victim rather than its encoded index. A W stage split into a registered match (W1) and a grant and tag update (W2), or per-rank push masks computed a cycle ahead, is not built. The estimate was pessimistic. The unit misses by 724.3 ps, and the worst paths (62 cells) no longer start at a write-back port but at R2's registered hit entries, whose pins reach the victim ranks, and end at the write-queue ports' valid and register fields.
     - ``make synth SYN_SMALL= SYN_LARGE=aby_rfc``; the README carries the result
   * - W2
     - Warp 3 evicts r9 into an empty bank 0 of the large build. In the next cycle the entry is held and still waits for its data, so a rule that a bank with a held write always offers one is broken on every push from an entry into an idle bank.
     - minor
     - A bank offers its oldest entry unless that entry waits for its data, which lasts exactly one cycle, and never offers the next oldest instead. ``aby_mrf_wq_checker`` asserts that the wait is one cycle and that no entry retires before its data.
     - ``dv/unit/regpath`` directed case ``directed_push_stage`` and the random streams, both builds
   * - W3
     - Small build, ``ADD x5, x6, x7`` allocates at beat 0 with its data held late, and beat 1 hits the entry in the landing cycle. The hit-over-late priority is then never exercised, because the beats write different threads, and it puts a priority chain into the slot write.
     - minor
     - The late write is one more writer of the AND-OR, and ``aby_rfc_checker`` asserts one writer per thread of an entry.
     - ``dv/unit/regpath`` directed case ``directed_push_stage``, which requires a second beat hitting in the landing cycle in the small build
   * - W4
     - The boundary text said that a write-queue push carries its payload with ``valid`` and ``ready``, which no longer holds for the data of the two RFC ports.
     - minor
     - The specification's text for ``aby_mrfwr_if`` states that the data of the RFC ports comes exactly one cycle after the handshake.
     - Document only

Boundary registers
------------------

Every output of a unit toward another unit now leaves from a flop, and the
RFC takes each write-back port into a small buffer. The review of that plan
found row H1.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - H1
     - Warp 3's ``ADDI x7`` allocates at W and evicts a dirty x1 that has never been written to the MRF. The write-back sits in the RFC's new write-queue register for a cycle. A read of x1 that R1 matched in the W cycle loses its hit to the entry change and reaches the collectors in the next cycle, finds the written bit clear and takes x1 as zero. With an older value in the bank it would wait only because the collector searches the queue a cycle later.
     - critical
     - The RFC's write-queue ports push on credits, so a push in its register always lands. In the cycle it arrives ``aby_mrf_wq`` shows it to every search as a queued entry at the place it takes, and sets its written bit in the view that the collectors read, so a read waits for it exactly as for a queued write. The busy bits of warp exit include it too.
     - ``dv/unit/regpath`` directed case ``directed_evict_read`` (x1 to x6 written after a relaunch, x7 evicts x1, then one read of x1 after a gap swept from 0 to 15 instructions until it reaches R1 in x7's W cycle; the case requires such a read), both builds. The whole test fails in the small build on a copy of ``aby_mrf_wq.sv`` that leaves the arriving pushes out of the written bits, outside the repository, where a first-write eviction is already read back as zero in an earlier directed case

Issue behind an address check
-----------------------------

The plan that lets a warp issue integer, FP and divide instructions behind
its own unchecked memory instruction was reviewed before it was built. Rows
E1 and E2 are the faults shown.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - E1
     - Warps 0 to 3 fill the global queue with atomics, so the load-store unit refuses warp 4's shared ``FLW f10, 0(x12)`` for about 200 cycles. Warp 4 issues five FMAs behind it whose accumulators miss the RFC. Four of them take the four collectors and cannot dispatch before the FLW, and the fifth holds lane 1's R2, so no warp issues an FP instruction until the FLW is taken.
     - major
     - A warp issues at most ``BEHIND_LIMIT`` (2) instructions behind an unchecked memory instruction, so one refused instruction leaves at least two collectors to the other warps. ``aby_sched_checker`` asserts the limit. Two warps behind refused instructions can still take all four collectors.
     - ``dv/unit/sched`` (the limit and the kinds allowed, with faulting checks); top-level case ``atomic_fp_issue`` with ``+fp_stall_max=64``, which passed in the large build (longest FP stall 15 cycles, 380 with the limit raised to 32 in a copy) and failed in the small build (416 cycles) until rows C1 and C2 closed the remaining case
   * - E2
     - The plan said the reference model would count the discarded instructions to agree with the counters, but how many issue before a faulting check depends on timing (a source read from a collector that loses its bank delays the check), so the same program can count five or six FMAs.
     - minor
     - The interface document gives counters 2, 3, 6 and 13 of a faulting warp as a range of up to two instructions past each faulting memory instruction. The testbench keeps comparing the counters exactly with its own counts at the same ports.
     - End-of-test counter cross-check in every top-level test, and a check of counters 2, 3, 6 and 13 against what the reference model ran, with two instructions and six sources allowed for each faulting memory instruction and two instructions for each warp of a killed CTA after the kill (the window the interface document states), in every top-level test; ``fault_behind_alu`` issues two instructions past its fault

Dispatch at read return
-----------------------

The change that lets a collector dispatch in the cycle its last bank reads
return, with each source taking the bank output around the collector
register, was reviewed in its plan. Rows E5 and E6 are the faults shown.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - E5
     - Every collector is held and R2 offers an FMA that misses the RFC. If the collector that dispatches in that cycle could take the FMA at once, the free-collector count would wait for ``aby_fpu``'s ``ready``, which comes back from ``aby_mrf``'s FP offer, and the chain of row L18 would return through ``operand.ready``, R2's accept and the R1 move.
     - major
     - A collector is free to R2 only from the cycle after its release, so the free count comes from the hold flops, and no other path hands a releasing collector to R2. ``aby_mrf_collect_checker`` asserts that no lane takes a collector in its release cycle. The dispatch registers are likewise free to R2 only from the cycle after their instruction leaves, and each issue lane has two of them, so that an all-hit stream is still taken every cycle.
     - ``dv/unit/regpath`` directed case ``directed_last_collector`` (four FP instructions hold the collectors, an ALU instruction waits in R2, and the collector freed by the first FP dispatch must be taken in the next cycle and not in its release cycle), both builds; the checker rule in every test
   * - E6
     - An FMA's three sources sit in three banks and are read in one cycle. The plan forwarded one returning bank read, so in the dispatch cycle the other two operands came from the collector register, which is written only at the end of that cycle and still held zeros.
     - major
     - Each source of the offered beat looks for its own return among all the banks, matched by holder, source and beat, and takes that bank's output. Sources without a return in that cycle come from the register.
     - ``dv/unit/regpath`` directed case ``directed_forward_banks`` (two sources in two banks, and in the large build an FMA with three sources in three banks, each required to dispatch in the cycle its reads return, with every operand checked), both builds

Global-load data through W
--------------------------

The register-path refinement that sends a global load's data through
write-back, so that it reaches the RFC at W like other results, has row G1.
A reviewer who had no part in it read the plan and the RTL it changes, and
rows G2 to G13 are the faults and notes of that review, in its order. Row
G14 was found later by reading the return path.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - G1
     - ``LW x5, 0(x6)`` of a warp whose threads read one line hits the L1. Its data goes to the MRF write queue and the ``ADD x7, x5, x8`` that follows reads x5 back from the MRF, so the value costs an MRF write and a read that the RFC could have saved.
     - major
     - A global load whose active lanes are all on one line is captured in one held result register of the load-store unit and leaves on ``wb_lsu`` with its data and ``global_load`` set. At W it follows rule 1 against the tags and owners of its own cycle, and any MRF write of it keeps the cause ``MRFWR_LOAD``. Other loads, atomics and a load that finds the register busy keep the MRF port.
     - ``dv/unit/regpath`` directed case ``directed_load_write`` (an allocation with a dirty victim, a partial mask, the second beat's hit in the small build, data during the warp's flush and for a warp without a slot, both written with the load cause, and a warp promoted into a new slot before its data returns), both builds; it fails on a copy whose W stage does not allocate global-load data. Held and unheld loads in every random stream of that testbench, with the cause of every direct MRF write checked. ``dv/unit/lsu`` phases ``held sizes`` to ``held stream``; ``make measure`` in the README
   * - G2
     - A held load's tag still owes nothing once its line is captured, so it completes without data while its data waits, and the held data's last beat completes it a second time. If the capture left the count alone instead, the tag would never complete, and after 64 held loads the unit would refuse every instruction.
     - critical
     - The capture counts the line down, and the tag completes through the completion register as usual. That completion carries the held data, its last beat raises ``done_long`` and frees the register, and the data is extracted at capture, so the tag may be freed when the completion is loaded. ``aby_lsu_return_checker`` asserts that the register is busy from capture until its completion leaves and that exactly one of its capture or its completion is pending meanwhile, and ``aby_lsu_checker`` that a tagged completion without held data carries no data.
     - ``dv/unit/lsu`` phases ``held register busy`` (write-back refused for 70 cycles, one completion, the tags free afterwards), ``held stream`` (80 single-line loads, more than the 64 tags, with a store, a FENCE and a two-line load among them) and ``held sizes`` (LW, LB, LBU, LH and LHU at every byte offset), with a check at every completion that all of its data came first, both builds
   * - G3
     - ``LW x0, 0(x6)`` on one line would leave as held data with ``wr_en`` set, and W would write it into warp register 0, which holds the thread indices.
     - critical
     - Q marks a load as single only when it has a destination, a held beat sets ``wr_en`` only with ``rd_en``, and ``aby_lsu_checker`` asserts that no write-back beat has ``wr_en`` without ``rd_en``.
     - ``dv/unit/lsu`` phase ``destination x0`` (no data on either path), both builds; top-level case ``held_load_x0`` (two LW x0 and an FLW and LW of the same line, then every thread index read again), both builds
   * - G4
     - A warp is demoted, or exits, with a held load in flight, and the data reaches W while the warp's slot is being flushed. ``aby_rfc_checker``'s rule that no result arrives during its warp's flush fires, and dropping the rule would hide a real scheduler fault for every other result.
     - major
     - The rule now exempts only global-load data on the load-store port, and the specification states that such data is the one long result that may reach the slot, matched against the owner and flush state of its own cycle. The formal harness lets a tracked global load deliver its data either as load-store write-back beats or through the load-store unit's MRF port, but the register-path proof is still not decided (see the README).
     - ``dv/unit/regpath`` directed case ``directed_held_flush`` (a slot of three entries, the release swept from before the flush request to after the slot is freed), both builds. The data must land at every walker index in the large build, and at the three empty steps in the small build, where a step that writes an entry takes both queue places. Directed case ``directed_held_flush_overlap``, both builds: warp 3's slot of six entries is being flushed when warp 4 asks for its flush, which the RFC holds back, and warp 4's held result must reach W in that wait (the case fails otherwise) and be read back after warp 4's flush
   * - G5
     - Small build: the first beat of a held ``LW x5`` allocates entry e, which stays pending, and the warp's flush starts before the second beat. The walker writes e back with the first beat's threads, and the second beat goes to the queue on its own. The queue keeps the order, but the MRF counts a register write only at its first beat, so the second beat's write is not counted, and the top-level counter cross-check of ``barrier_rounds_limit4`` failed on it.
     - major
     - The RFC accepts a write-back flush only when the slot has no pending entry, so the second beat hits first. It needs no queue room, and a held result keeps write-back from its first beat to its last (``aby_lsu_checker`` asserts it), so the wait is short. ``aby_rfc_checker`` asserts that a write-back flush never walks a pending entry and that a slot leaves its flush empty. A drop does not wait.
     - ``dv/unit/regpath`` directed case ``directed_held_beats_flush`` (flush requested after the first beat, second beat 4 and 40 cycles later, which must hit before the flush starts, then reads of x9), small build; top-level ``barrier_rounds_limit4`` and ``held_load_x0``, small build, which failed the counter cross-check before the fix
   * - G6
     - If the capture compared the response mask with the tag's mask, or refilled the register in the cycle it drains, ``wb_lsu.ready`` and a 64-way mux would reach the response stage and ``mrfwr_lsu``, which lie behind the RFC's failing write-queue paths.
     - major
     - Q stores whether a load qualifies as one tag bit, from its line split, so capture reads one flop and the register's busy flop, and a response in the draining cycle takes the MRF port. The write-back source is chosen from flops only. The RFC's own change is the cause of a direct write, which no logic in the MRF uses.
     - ``dv/unit/lsu`` check that a response taken while the register is busy or draining never leaves by write-back (12 and 8 such responses in the large and small runs of ``held stream``, in which 35 and 37 of 80 single-line loads returned by write-back); ``make synth SYN_SMALL= SYN_LARGE=aby_rfc`` after the change, -731.8 ps against -724.3 ps before with the same worst paths (R2's hit entries to the write-queue ports); ``make synth SYN_SMALL= SYN_LARGE=aby_lsu`` after the change, +628.8 ps against +657.2 ps before (618,871 cells, 51,291 flops and 64 macros against 598,199, 50,193 and 64), and none of its ten worst paths in the return path (they run from ``ctx.warp_cta`` to ``exec.ready`` and the gather register, and from the shared queue to the replay count)
   * - G7
     - Three sources share ``wb_lsu``, and a stream of held results could keep tagged completions waiting.
     - minor
     - None needed. The held result is the payload of a tagged completion, so write-back still alternates between shared results and tagged completions, and completions leave lowest tag first as before.
     - ``dv/unit/lsu`` phase ``held stream``; the top-level completion-wait probe fails any tagged completion that waits more than 64 cycles behind held results or an idle port (the bound row G10 uses for the same port), in every top-level test, with ``held_completion`` on both builds
   * - G8
     - W would label held data as uncached, partial or evicted, so the probes' per-cause tables would move load writes elsewhere. A small-build beat without active lanes would also be written as an empty MRF write.
     - major
     - ``aby_wb_if`` has a ``global_load`` bit, low on every other unit, and W gives the MRF writes it makes for such data the cause ``MRFWR_LOAD``. ``aby_rfc_checker`` asserts the cause. An empty first beat is still sent with ``wr_en`` set, as every other unit's results are, because skipping it leaves the second beat as a register write that the MRF counter misses.
     - ``dv/unit/regpath`` cause check on every direct MRF write; ``dv/unit/lsu`` phase ``held upper half``; the counter cross-check of every top-level test; ``make measure`` reports total MRF reads and writes against the bypass run
   * - G9
     - Held results of warps without a slot or under bypass cannot allocate, yet would move from the load-store unit's MRF port to the RFC's, and change the bypass reference run of target 1.
     - minor
     - Under bypass a load is never marked single, so the reference run is unchanged. Partial masks still qualify, because a partial result allocates an entry that holds part of a register. Slot ownership at capture is not used, because the load-store unit does not see it, and W decides by its own state.
     - ``dv/unit/lsu`` phases ``bypass`` and ``held partial mask``; ``make measure`` cycles in the README
   * - G10
     - A held result needs queue room or a victim at W, where ``wb_lsu`` is the last writer, so shared results and completions behind it wait when higher writers fill the queue.
     - minor
     - Stated in the specification. No deadlock was found, because the queue drains by bank grants alone.
     - Random streams of ``dv/unit/regpath`` with held loads; the testbench reports the refused ``wb_lsu`` cycles and their longest run per phase and fails on a run past 64 cycles (longest seen 13 cycles in the small build and 4 in the large build)
   * - G11
     - Rule 4 and the scoreboard leave nothing for a held result to hit, so a planned hit test would test nothing.
     - minor
     - ``aby_rfc_checker`` asserts that global-load data hits only at a later beat, which is the small build's second beat on the entry its first beat allocated.
     - The assertion in every regpath and top-level run; ``directed_load_write`` counts the second-beat hit in the small build
   * - G12
     - Collecting W's direct MRF writes of held data in the testbench monitor as well would collect every lane twice.
     - minor
     - The monitor is unchanged. It already compares every write-back beat with data, so held results are compared at W.
     - Top-level runs of both builds
   * - G13
     - One held register captures at most one load at a time, and a held allocation can evict a live value, so the gain may be small.
     - minor
     - The README gives the per-kernel effect from ``make measure`` and the share of global loads captured (63.6% to 96.0% by kernel). A second held register was not tried.
     - ``make measure`` on both builds (probe line ``held loads``); ``dv/unit/lsu`` phase ``held stream`` prints the share of loads captured
   * - G14
     - Small build: ``LW x5`` of threads 16 to 31 on one line finds the held result register busy, or runs under bypass, and takes the response stage. The stage skipped the empty first beat and wrote only the second, so counter 1 (MRF writes), which counts a register write at its beat-0 row, missed the write. Data, completion and scoreboard release were right and nothing could hang. The counter cross-check passed only because the other writes of each test left room under its bound of 32 RAM writes per counted write.
     - minor
     - The response stage writes every beat of a line from beat 0, an empty one with an empty mask, as every other producer of the MRF write queue does. ``aby_lsu_return_checker`` asserts that the port's beats come in order from beat 0 unless a kill ends the write.
     - ``dv/unit/lsu`` check of the beat order and the register writes of every load on the MRF port, and phases ``MRF upper half``, ``MRF lower half``, ``MRF lines split by beat`` and ``MRF upper half behind a held result``, both builds; top-level ``load_high_lanes``, ``bypass_load_high_lanes``, ``load_upper_beat``, ``load_upper_beat_slow``, ``bypass_load_upper_beat`` and ``load_line_split``, both builds. On copies without the fix the unit testbench fails in the small build with the checker and without it, and ``bypass_load_high_lanes``, ``bypass_load_upper_beat`` and ``load_line_split`` fail the counter cross-check there

Memory-bound work in the holders
--------------------------------

Row E1's limit of two instructions per warp left ``atomic_fp_issue`` failing
in the small build. A cycle trace of that case showed the faults of rows C1
and C2, and the change that closes them (memory instructions always take a
collector, and the scheduler's limit on memory-bound work) was reviewed in its
plan by a reviewer who had no part in it. Rows C3 to C7 are the faults of that
review.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - C1
     - Small build, ``atomic_fp_issue``. Warp 0's ``AMOADD.W x0, x14, (x12)`` hits the RFC for both sources and goes to the lane's one dispatch register, where the load-store unit refuses it while the global queue is full. The warp's next instruction, ``ADD x12, x12, x15``, also hits, finds no older collector of its warp and waits in R2 for the dispatch register. Every warp then stops for 350 to 420 cycles, often with all four collectors empty.
     - critical
     - A memory instruction always takes a collector, even when it reads nothing from the MRF. Instructions behind it find an older collector of their warp and take collectors too, so memory-bound work never holds a dispatch register.
     - ``dv/unit/regpath`` directed case ``directed_refused_memory`` (a shared load that reads nothing waits while the load-store unit refuses it, and an all-hit instruction of another warp must complete within 40 cycles), both builds; it fails on a copy of ``aby_mrf.sv`` without the rule under ``build/``. Top-level ``atomic_fp_issue`` with ``+fp_stall_max=64``, both builds (longest FP stall 28 cycles small and 5 large, 416 and 10 before)
   * - C2
     - Five warps each hold a refused memory instruction and up to two instructions behind it, up to 15 instructions for four collectors and the dispatch register (an all-hit AMO went to the dispatch register before row C1). With every collector held by such work, an FMA of an FP warp waits in R2 and, in the small build, stops every warp.
     - major
     - The scheduler counts memory-bound work (a memory instruction from its pick to its address check and every instruction picked behind it until that check) and picks a memory instruction, or anything behind an unchecked one, only while the count stays within ``MEM_BOUND_LIMIT`` (3), so one collector and the dispatch registers always stay with other work. ``aby_sched_checker`` sums its own count over the warps and asserts the limit.
     - ``dv/unit/sched`` phase ``refused`` (checks delayed 100 to 300 cycles while five warps stream loads with two FMAs behind each and three stream FMAs), which asserts the limit every cycle from the testbench's own count, both builds; it fails on a copy of ``aby_sched.sv`` without the limit under ``build/``. Top-level ``atomic_fp_issue``, both builds
   * - C3
     - Warp 4 has an unchecked FLW and nothing behind it. In the cycle its check arrives the picker takes its next FMA, because ``check_pending`` is still set. If that pick were counted, the check would release only the FLW, since ``behind`` is cleared by the check, and the count would rise by one each time until no memory instruction could issue again.
     - critical
     - A pick in the cycle of its own warp's check is not counted, because that check releases what it would wait for. ``aby_sched_checker`` keeps its own count per warp from picks and checks and asserts that it equals the scheduler's.
     - ``dv/unit/sched``, both builds: the random phases, with checks 2 to 6 cycles after the hand-over, must see a pick behind an access in the cycle of its check (288 in the small build and 495 in the large, seed 1), and every phase ends with the count at zero. The test fails on a copy of ``aby_sched.sv`` that counts such picks
   * - C4
     - At most ``MEM_BOUND_LIMIT`` counted picks are in flight, so with about five cycles from pick to check the large build makes at most 0.6 counted picks a cycle. ``msgemm4x4`` needs about 0.43 FLWs a cycle at 85% FMA issue, and the FMAs behind each FLW count too. In the large build the FP lane may pick a counted FMA only while the count is at most one.
     - major
     - The limit is kept in both builds, because several warps with refused stores stop FP issue in the large build as well (the verification team's cases ``fp_issue_scatter`` and ``fp_issue_bank_storm``, FP stalls of 1,674 and 117 cycles before the change). By ``make measure`` the large build loses up to 11 points of target 2 (``msgemm`` 9.2% over all-active against -1.4% before) and 3.5 points of target 3 (``msgemm4x4`` 45.9% against 49.4%), and the small build moves by less than a point in target 3.
     - ``make measure`` on both builds, every kernel
   * - C5
     - With row C1 every FLW of ``msgemm4x4`` takes a collector for at least two cycles instead of lane 0's dispatch register, about 0.9 collector-cycles a cycle of four, on the resource that already limits target 3. Stores and AMOs take collectors too.
     - major
     - Not changed. A dispatch register for memory instructions alone would keep all-hit loads off the collectors, but it adds a holder to ``aby_mrf``. Its share of the cost in the row above is not separated from the limit's.
     - ``make measure``, collector probe of ``msgemm4x4``
   * - C6
     - The count update ran from the grant through a 48-wide reduction per lane and a 2-bit add into the flop, behind the scheduler's worst path (+19.7 ps at 2,500 ps).
     - major
     - The counted picks are registered per lane straight from the grant reduction, like the issue register's fields, and added to ``mem_count`` a cycle later. The room compare adds those registered bits to ``mem_count``, so it uses flops only and the limit stays exact.
     - ``make synth SYN_SMALL= SYN_LARGE=aby_sched``: the first build, whose per-lane bits were ORed in a loop over the warps, missed by 622.6 ps into ``mem_picked_q`` (74 cells). With OR reductions the unit has +35.7 ps (174,050 cells, 19,153 flops), and its worst paths are the barrier demotion's ``promote_count_q`` as before, with no ``mem_`` path among the ten worst (the tenth has +211.0 ps)
   * - C7
     - A warp that the limit holds is not ready, so ``ready_cycles`` restarts and no assertion covers its wait, and this hold depends on other warps' progress.
     - major
     - The hold is a term of ``can_issue``, per lane. ``aby_sched_checker`` counts, for every warp that is ready or held only by the limit, the cycles in which it was ready and its slot could take it and it was not picked, without restarting on held cycles, and asserts the issue bound on that count. The held warp's ``since_issue`` keeps running, so it is overdue when room returns and goes first, longest idle first.
     - The assertion in every unit and top-level run; ``dv/unit/sched`` phase ``refused``, both builds. ``make formal FORMAL_TASKS="sched:pool sched:issue sched:progress"`` passes with the limit in the RTL (104 s, 3 s and 31 s), but its harness has no property for a warp held by the limit, so that bound is checked in simulation only


Divide credits (reviewed, not built)
------------------------------------

Four warps issuing divides back to back beside four FMA warps stop FP issue for
1,055 cycles in the small build and 1,221 in the large (top-level
``div_fp_issue``), because the divides take every collector while the divider
works on one warp instruction at a time. We reviewed a plan to pick a divide
only while fewer than two divides were counted between their pick and their
completion on the divider's ``done`` port. The review showed the faults below,
and a plan that fixes them needs a credit returned by the divider and a
dispatch place inside it, so the plan was not built. A later version must carry
each fix and its test. ``div_fp_issue`` stays a listed known failure until then.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - K1
     - Warp 2 issues ``DIV x0, x6, x7`` and ``REMU x0, x8, x9``. Both are counted at pick, but x0 gets no write-back, so nothing reaches ``done`` and the count stays at two. No divide is ready again until reset. A divide with an empty mask, or one removed by a kill before it reaches the divider, loses its credit the same way.
     - critical
     - The divider returns the credit when a divide leaves it, whatever its destination, mask or kill state, and a picked divide is never dropped before the divider.
     - A checker assertion that the count equals the divides between pick and leaving the divider and is zero with no CTA resident; random programs with x0 destinations and empty masks before divides; a kill with two divides behind it followed by a kernel of divides
   * - K2
     - Warp 0's DIV takes the second credit and waits in a collector behind warp 1's DIV. Warp 0's ADDI, FLW and FMA behind it issue, and rule 6 holds them behind the DIV, so they take the other three collectors. FMA warps then wait in R2 for about 140 cycles.
     - major
     - The second credit is a place inside the divider (a one-entry operand register). A divide leaves its collector when it enters that place, and entering it counts as dispatch for rule 6.
     - ``div_fp_issue`` with mixed work behind each divide, both builds, FP stall against 64 cycles
   * - K3
     - The count reads one while warp 1's DIV runs. Warp 0's DIV is picked in cycle t and is still only in the pick register in t+1, so warp 2's DIV is picked too, and three divides are in flight.
     - major
     - The pick compares the count plus the previous cycle's pick bits against the credit limit, as the memory-bound count does.
     - A checker assertion that divides in flight never exceed the credits; the scheduler proofs at 4 warps with the credit added
   * - K4
     - Warps 0 to 3 each loop over one DIV. A credit returns about every 142 cycles, all four are past the 64-cycle bound each time, and the oldest wins every credit, so warp 3's first divide waits about 27,000 cycles.
     - major
     - Overdue warps already go least recently issued first. The plan must also keep a warp's wait counting while it is held only for want of a credit, as it does for the memory-bound limit (row C7).
     - The four-warp divide loop with each warp's first divide bounded by the divide warps times the divide time; the progress proof with a credit-gated unit
