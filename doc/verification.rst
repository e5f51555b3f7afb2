Verification
============

The SM is checked at two levels. Each of the eleven unit testbenches in
``dv/unit`` (``alu``, ``ctrl``, ``div``, ``fetch``, ``fpu``, ``l1d``,
``lsu``, ``regpath``, ``sched``, ``sfu``, ``simt``) drives one unit or the
register path through its interfaces and checks what comes out. The
top-level testbench runs whole kernels on the SM with the C reference model
over DPI, and compares every retired warp instruction (PC, active mask,
destination and per-lane values) and the final memory with the model. The L2
is a behavioural AXI4 slave with random latency, reordering across IDs and
backpressure. The bound checker modules are built into every unit and
top-level simulator, so their concurrent assertions run in every test.

The figures on this page are from this tree unless a section names the
commit of the tree it was measured on.

Results
-------

.. csv-table::
   :header: "check", "figure", "make target"

   "unit testbenches, both builds, from random initial state", "22 of 22 pass (11 units)", "``make test``"
   "top-level runs of the SM against the model, both builds, from random initial state", "249 of 251 pass (125 of 126 large, 124 of 125 small)", "``make -f dv/top.mk`` (in ``make test``)"
   "reference model alone, both builds", "266 of 266 runs pass", "``make -f dv/top.mk`` (in ``make test``)"
   "top-level tests listed as known failures", "``div_fp_issue`` on both builds, which fails", "``dv/tests/known_failures.txt``"
   "single-thread kernels against ``qemu-riscv32``", "6 of 6 programs agree register by register", "``make isa-check`` (in ``make test``)"
   "random programs outside CI, seeds 9 to 16", "16 of 16 runs of the SM pass", "``make random SEEDS=9-16``"
   "random programs outside CI, seeds 57 to 88", "64 of 64 runs of the SM pass, and the model alone 64 of 64", "``make random SEEDS=57-72``, ``make random SEEDS=73-88``"
   "line coverage of ``rtl/``, both builds", "98.8% (lowest unit ``aby_fetch``, 97.0%), one exclusion", "``make test``"
   "branch coverage of ``rtl/``, both builds", "99.8%", "``make test``"
   "cover points", "16 of 16 hit", "``make test``"
   "deliberate test bugs", "29 of 30 killed, M18 waived as equivalent", "``make mutants``"
   "SFU error, worst over a dense sweep (2 ulp at most)", "FRCP 0.877, FRSQRT 0.562, FLOG2 0.542, FEXP2 0.989 ulp", "``make unit TEST=sfu``"
   "L1 ordering model", "504,824 states, no error, no deadlock", "``make model``"

Initial state
-------------

Every unit and top-level run starts from random initial state, in ``make
test``, ``make random`` and ``make measure`` alike. The simulators are built
with ``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2``, so every flop, latch and flop-array RAM of the
RTL, and every testbench variable without an initializer, starts at a random
value. A control flop without a reset, or a read of a RAM word before its
first write, can then show up as a failure. The seed of that state is a checksum of ``SEED``, the build and the
test's name (with the variant in ``make measure``), taken into the range 1 to
2^31 - 1 that Verilator accepts. Each run prints it on the first line of its
log and in its result line, for example ``PASS top saxpy (small) seed
1804832842 [2 s]``. ``RAND_SEED`` sets the seed of every run of one make, so a
run is repeated exactly by naming it alone with its seed and the same
``SEED``:

.. code-block:: sh

   make unit BUILD=large TEST=l1d RAND_SEED=1885638947
   make -f dv/top.mk BUILDS=small TOP_TESTS=saxpy RAND_SEED=1804832842

Resets
------

The Interface document gives a reset no minimum length, so a reset that
holds ``rst_n`` low at one rising edge is a whole reset, and the testbenches
take such resets in mid-traffic as well as longer ones. Each unit testbench
waits for the work it wants in flight (a fill part way through its beats, a
store on the bus, a write-queue grant, a divide running, a slot flush, a
stalled write-back), resets for one edge, checks the reset state and an
access in the first cycle with ``rst_n`` high, and runs its random traffic
again. The counts are 8 (``regpath``, ``sched``, ``ctrl``), 9 (``fetch``),
12 (``alu``, ``div``, ``fpu``, ``sfu``, ``simt``), 16 (``l1d``) and 18
(``lsu``) a run. At the top level ``reset_lanes`` and ``reset_random`` reset
the SM 16 and 6 times with reads, writes and RFC write-backs in flight, check
every register's reset value and a read and a write taken in the first cycle,
and then run the kernel to the end against the model (Test cases, section
Reset options).

A property that compares with an edge before its own first edge (``$past``,
``$rose``, ``$fell``, ``$stable`` or ``$changed`` in the antecedent, or with
no implication) would read, at the first edge after a one-edge reset, the
values sampled at the reset edge, before the reset cleared them. Each checker
with such a property keeps ``rst_q``, a copy of ``rst_n`` one edge late with
no reset of its own, and disables the property with ``!rst_n || !rst_q``. A
look-back that stays inside the attempt, as in ``a |=> $stable(b)``, keeps the
plain ``!rst_n``, because Verilator drops an attempt when ``rst_n`` is low at
any of its edges. Checker registers that copy design state are cleared by the
same reset as that state. ``make lint`` runs ``scripts/aby_reset_guard.py``
over every checker and testbench file, and it fails on a look-back without
the guard, on an ``rst_q`` that is anything but that copy, and on an
assertion it cannot parse. It checks its own fixtures in
``scripts/test/reset_guard`` first. It does not check checker registers.

Top-level tests
---------------

``make test`` runs the kernel suite, the directed cases and the random
programs of seeds 1 to 8 on both builds, each as a top-level test against the
model, and the model alone on the same cases. The directed cases include the
18 load cases of the held global-load path and 14 cases of memory work beside
FP issue, held loads under flushes, kills and exits, and loads of the small
build's second beat (``fp_issue_*``, ``held_flush*``, ``held_many*``,
``held_kill_exit*``, ``load_upper_beat*``, ``bypass_load_upper_beat``,
``load_line_split``), as well as ``load_high_lanes`` and
``bypass_load_high_lanes``. Four ``withdraw_*`` cases write CTRL.HALT and
withdraw it before STATUS.HALTED again and again across the drain and the
flush, and ten ``bus_lane_*`` cases check the lane that a bus error on a load
or atomic records, with PRED, shared lanes, the held load and both beats of
the small build. The cases and their options are described in Test cases.

Every top-level test has a cycle watchdog and a 1,800 s wall-clock limit.
Random programs keep a 1,000,000-cycle watchdog and ``regs_max`` a
400,000-cycle one. The random generator (``dv/gen/aby_randgen.py``) weights
nested divergence, loops with per-lane trip counts, PRED, JALR groups,
barriers, shared and global atomics, FCSR traffic, DEAD hints, injected
faults and bus errors (Test cases, section Random programs). The monitor
keeps each warp's outstanding instructions in issue order under a full issue
count, because the 8-bit sequence number wraps while a load, atomic or divide
of the warp can still be waiting. A write-back or LSU register write goes to
the oldest outstanding instruction of its warp with its sequence number whose
PC, destination and unit agree. That is exact for register writers, and the
summary line counts the ambiguous matches, where two instances of one
instruction without a destination were outstanding together. The monitor
rejects a third instruction issued past a warp's own fault. In random
programs with a fault, a store of the killed CTA still in flight at the kill
is checked only to leave its own or an older value, words touched by an
atomic in flight are left out of the final memory comparison, and the monitor
stops comparing a faulting warp at its faulting instruction.

Memory-bound limit
~~~~~~~~~~~~~~~~~~

The cases of the memory-bound limit (Design review, rows C1 to C7) were run on
both builds with
``make -f dv/top.mk BUILDS="small large" TOP_TESTS=<cases> MODEL_TESTS=<same>``.
``atomic_fp_issue``, random programs 1 to 4, ``sgemm_l2_200``,
``histogram``, ``histogram_limit2`` (small build only), ``saxpy``,
``stencil``, ``fault_younger_window``, ``fence_mixed`` and ``load_demote``
pass in 25 of 25 runs of the SM and 26 of 26 runs of the model. The 14 cases
of memory work beside FP issue and the held path pass as listed above. The
longest FP stall against the bound of 64 cycles is:

.. csv-table::
   :header: "case", "what it does", "small build (cycles)", "large build (cycles)"

   "``atomic_fp_issue``", "four warps streaming global AMOADDs beside FMA warps", "28", "5"
   "``fp_issue_atomic_one``", "one atomic warp", "16", "5"
   "``fp_issue_bank_storm``", "four warps whose shared accesses conflict on one bank", "22", "3"
   "``fp_issue_scatter``", "four warps storing to 32 lines an instruction", "32", "11"
   "``fp_issue_atomic_data``", "four warps whose atomics return data through the MRF write queue", "30", "4"

The ``sched`` and ``regpath`` unit testbenches (``make unit TEST=sched``,
``make unit TEST=regpath``) and ``make lint elab`` pass with the limit.

Global loads on the small build's second beat
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every MRF register write of the load-store unit's testbench is checked to send
its beats in order from beat 0, in four directed phases (Design review, row
G14). ``load_high_lanes`` and ``bypass_load_high_lanes`` pass on both builds
(``make unit TEST=lsu``,
``make -f dv/top.mk TOP_TESTS="load_high_lanes bypass_load_high_lanes"``).
On a copy without the return-stage fix the unit testbench fails in the small
build, and ``bypass_load_high_lanes`` fails the counter cross-check there
(6,848 RAM writes against at most 6,144 for 192 counted writes).

Counter cross-check
~~~~~~~~~~~~~~~~~~~

At the end of every top-level test the testbench reads every counter and
compares it with its own count (Test cases, section Counter checks). Cycles,
issue slots, RFC hits and misses, L1 hits and misses, FMA issues,
shared-memory replays and bank conflicts are compared exactly. MRF reads and
writes are held within bounds from the MRF's RAM accesses, one to 32 RAM
writes for each counted write, and demotions and elided writes within bounds.
Elided writes have only an upper bound, one for each register named by an
issued DEAD hint, because an RFC entry that holds some threads of a register
is elided on its own.

Instruction-set cross-check
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Spike is not served by any package here, so ``qemu-riscv32`` from Debian's
``qemu-user``, an RV32IMF implementation written independently of this
project, stands in for it. ``make isa-check`` runs single-thread kernels (no
SIMT instructions, IDs passed as arguments) on it with a register dump before
every instruction, and compares every integer and FP register and ``fcsr``
with the reference model's trace.

Coverage
--------

Coverage comes from the same runs as the pass or fail of ``make test``. Every
simulator is built once with Verilator's line, branch and user coverage, and
``make coverage`` reports the data of the last ``make test`` again. The one
exclusion is a fault of Verilator 5.052, which does not count the line point
of a ``case`` arm that is a ``return``. The line points of the shared-atomic
arms in ``aby_lsu_smem.sv`` are excluded with that reason, and their branch
points count and are hit. The 16 cover points include the five corner cases
of the requirements and a full MRF write queue (Coverage, section Cover
points).

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks at 4 warps and 2 lanes
(``rtl/cfg/formal``) and fails unless every task passes, so a counterexample,
an error or a time-out fails it. The tasks and their engines are described in
Formal proofs, which also lists the planted faults each proof
was shown to catch.

.. csv-table::
   :header: "task", "property", "result on this tree"

   "``sched:pool``", "pool conservation", "proved unbounded (k-induction)"
   "``sched:issue``", "issue bound", "proved unbounded (k-induction)"
   "``sched:progress``", "promotion bound, with lazy barrier demotion", "proved unbounded (k-induction)"
   "``mrfpath:facts``, ``mrfpath:prove``", "MRF half of register coherence: a dispatched read returns the latest value, credit pushes of the RFC's write-queue register searched in their arrival cycle (design-review row H1)", "proved unbounded (k-induction)"
   "``rfcpath:facts``", "control facts of the RFC part (pins, buffers, credit pushes, flush walk)", "proved unbounded (k-induction)"
   "``rfcpath:bmc``", "RFC half of register coherence", "no counterexample up to 6 cycles (steps 0 to 5)"
   "ten ``rfcpath:reach_*`` tasks", "hits, evictions, partial entries, merges, loads, held loads, DEAD hints, bypass and a flush walk are reachable in the RFC harness", "each reached, the deepest at step 14"
   "``regpath:bmc``", "``read_returns_latest`` over the whole register path", "no counterexample up to 7 cycles (steps 0 to 6)"
   "``regpath:reach_full``, ``regpath:reach_walk``", "a full write queue, and a flush walk that meets one, are reachable", "each reached"

The RFC half was proved unbounded (``rfcpath:facts`` and ``rfcpath:prove``)
on the RTL before the RFC's write-back input buffers and credit ports, and
with the MRF half it gave register coherence at 4 warps, 2 lanes and 3 RFC
entries a slot without a bound. On this tree ``rfcpath:facts`` is proved
again, but the inductive step of ``rfcpath:prove`` fails on a state that
cannot be reached (a DEAD hint acting in the cycle its entry is granted for
write-back while two tracked misses wait) and that no written invariant
excludes yet, so it is not in ``FORMAL_TASKS``, and register coherence of
written values rests on the bounded tasks above and on
``aby_mrf_coherence_checker`` in every top-level test. The guided ``regpath:reach_read`` met no read of a value written by a
unit by step 10 and had no answer for step 11 after 5 minutes, so it is not in
``FORMAL_TASKS`` either. The scheduler harness has one issue slot, so the
large build's second greedy slot is covered only by the checker's one-hot
assertion in simulation.

Deliberate test bugs
--------------------

``make mutants`` applies each row of ``dv/mutants/table.tsv`` to a copy of the
RTL and runs the test the row names. 29 of the 30 are killed. M18 is waived as
equivalent, because its extra loop iteration indexes out of range, reads zero
and writes nothing.

Register-path directed cases
----------------------------

The regpath directed cases for Design review, rows V1 (``directed_kill_reuse``)
and V3 (``directed_pinned_wait``) have been seen to fail only on copies of the
RTL without their rules. On the small build, with the bound checkers left out
of the copy, the V1 case reports that the killed warp's DEAD removed the new
owner's x1, and the V3 case that no port waited for a victim. With the
checkers in, ``aby_rfc_rstage_checker`` and ``aby_rfc_checker`` stop the run
first. Neither copy is in ``make mutants``. On the copy without the row D4
rule the older same-cycle victim case fails first, so ``directed_hit_alloc``
has not been seen to fail on its own.

The register-path testbench also checks a held result that reaches W while
another slot's flush holds its warp's flush request back (case
``directed_held_flush_overlap``, row G4), and the count and longest run of
cycles in which W refuses ``wb_lsu``, reported per phase and failing past 64
cycles (row G10). The longest run seen is 13 cycles in the small build and 4
in the large build (``make unit TEST=regpath``).

L1 ordering model
-----------------

``make model`` runs the Murphi model of the L1's same-line ordering and MSHR
rules (``dv/model_check``). It explored 504,824 states with no error and no
deadlock on the tree before the eighth line fill buffer, whose rules are
unchanged.

Gate-level simulation
---------------------

``make gate-sim`` runs the small build's netlist in three steps.
``make gate-cells`` checks the cell rewrites described below.
``make gate-saxpy`` runs one top-level case (``GATE_CASE``, saxpy by default)
in Icarus and compares the whole final memory with a reference-model run of
the case, because a netlist has no retire monitor. ``make gate-reset`` starts
the netlist from unknown state in Icarus and checks that every control output
is known from the last reset cycle on, for 33 cycles. Each step prints its
wall-clock time and peak memory. ``SYN_TIMING=0`` on ``make synth`` gives a
netlist for these steps without timing it.

Results
~~~~~~~

The netlist is that of the RTL of commit ced70fa, which is before the
memory-bound limit and the load-store return fix.

.. csv-table::
   :header: "check", "result", "make target"

   "reset from unknown state", "passes, the 11 control outputs known from the last reset cycle on for 33 cycles (rewrite as UDPs 23 s, compile 350 s at 8.2 GB, run 49 s at 2.2 GB)", "``make gate-reset``"
   "saxpy", "passes, the kernel ending in 7,115 cycles as the RTL does in this testbench and the final memory matching the model (compile 349 s at 8.2 GB, run 3,648 s at 2.2 GB from the zero start, about 2 cycles a second)", "``make gate-saxpy``"
   "cell rewrites", "169 combinational cells proved equal to Yosys's reading of the Liberty functions, and all 185 cells agree between the assignment and UDP forms", "``make gate-cells``"

The netlist built for ``make gate-saxpy`` starts every flop, latch and RAM
word at zero (``GATE_ZERO_START=1``, the default). From unknown state the same
netlist ran 11,000 cycles at about 17 a second without finishing the kernel
and was stopped by hand. We take that to be unknowns that the gates cannot
resolve, but it was not traced to a flop. The start from unknown state is what
``make gate-reset`` checks.

Testbench
~~~~~~~~~

Icarus has no DPI, so the case goes through files. ``dv/gate/aby_gate_case.c``
writes the case's global window (one 256-bit bus beat a line) and its launch
registers before the run, and afterwards reads the window back and checks it
against the model as the Verilator testbench does. The Icarus testbench
(``dv/gate/tb_aby_gate_icarus.v``) holds the window in an array behind an
in-order AXI4 slave with a 20-cycle read latency and an exclusive monitor,
launches the kernel, waits for idle and checks ``K_DONE`` and
``FAULT_CAUSE``. A bus access outside the window, a host access that times
out, or a run past the case's cycle limit (200,000 cycles unless the case sets
one, or ``GATE_MAX_CYCLES``) fails the run. The testbench takes only cases of
one accepted launch with no settings registers. On the RTL of the small build
(built with Verilator, the bound checkers included) saxpy passes in 7,115
cycles. ``GATE_SIM=verilator`` runs the case in Verilator with the DPI
testbench instead (``dv/gate/tb_aby_gate.sv``).

Cell models
~~~~~~~~~~~

Neither simulator takes the platform's cell models. Verilator rejects their
UDPs, and their flops never load in Icarus, so ``dv/gate/aby_gate_expand.py``
rewrites the netlist first. For Verilator every combinational cell becomes an
assignment of its Liberty function, and every flop, latch and clock gate the
logic of ``dv/gate/aby_gate_cells.v``. For Icarus every cell becomes a UDP
instead, with the sequential ones from ``dv/gate/aby_gate_primitives.v``. A
combinational UDP lists the prime implicants of its output and of the
output's complement, so it gives a known output wherever every completion of
its unknown inputs agrees. That is less pessimistic than the assignment, and
it is what a reset check needs. ``make gate-cells`` proves every assignment
equal to Yosys's reading of the Liberty files and runs both forms of every
cell side by side in Icarus, each combinational cell over all input vectors
with up to two unknown inputs, and the sequential cells over 4,000 random
steps from unknown state.

The rewrite runs in one pass over the netlist text. Flattening the library
cells in memory with Yosys takes about 12 KB a cell, which would be 34 GB for
the whole small build's 2.8 million cells.

Verilator build
~~~~~~~~~~~~~~~

``make gate-saxpy`` runs in Icarus because the Verilator build does not fit
the machine. ``GATE_BLOCK_CELLS`` (20,000 by default) marks every module of at
least that many cells as a hierarchical block, which Verilator compiles on its
own and links, so the C++ compilers stay small, and ``GATE_BLOCK_CELLS=0``
builds one model. Verilator's first pass still reads the whole netlist, and
Verilator hands every block's own process all the source files of the command
line. With blocks, the first pass held 5.9 GB for the million cells of
``aby_lsu_l1d``, and each block's process held about 4 GB whatever the
block's size, so the whole SM would need about 16 GB for the first pass.
Writing each module to its own file does not help. On the ``aby_ctrl``
netlist with each module in its own file, found through ``-y``, every block
process still read all four modules, because the testbench file it is given
instantiates the top, and the top cannot be left to ``-y`` since
``--top-module`` is not looked up there. The block build has been checked on
unit netlists, and the saxpy testbench builds and passes with blocks on the
RTL of the small build (``aby_sched_age`` as a block, built by hand with the
``make gate-saxpy`` flags), but not yet on a netlist.

``make gate-cost`` measures every build step on any synthesized top, and with
``GATE_COMPARE=1`` it also checks the block build against one model over
3,000 cycles of random inputs. The figures below are wall-clock times and peak
memory on the shared 8-core machine, on the netlists of commit ce58d9e.

.. csv-table::
   :header: "step", "``aby_ctrl``, large (66,335 cells)", "``aby_sched``, large (173,134 cells)", "``aby_lsu_l1d``, small (1,024,520 cells)"

   "rewrite, either form", "5 s", "5 s", "23 to 32 s, 20 MB"
   "Icarus compile, UDPs", "3 s, 0.19 GB", "16 s, 0.58 GB", "93 s, 2.8 GB"
   "Icarus compile, assignments", "", "149 s, 1.2 GB", ""
   "``vvp`` load, UDPs", "1 s, 0.05 GB", "6.5 s, 0.16 GB", "18 s, 0.74 GB"
   "Verilator build with blocks, ``-j 2``", "195 s, 0.41 GB", "516 s, 3.2 GB", "ended by the out-of-memory killer after 225 s, first pass at 5.9 GB"
   "Verilator build as one model, ``-j 2``", "136 s, 0.48 GB", "1,237 s, 4.4 GB", ""

The ``aby_ctrl`` column is
``make gate-cost GATE_COMPARE=1 GATE_BLOCK_CELLS=3000 GATE_JOBS=2``, whose
block build and one model agreed over the 3,000 cycles (97 distinct output
values). The ``aby_lsu_l1d`` column is ``make gate-cost GATE_JOBS=2``. The
``aby_sched`` column was measured by running the same commands by hand, with
blocks of 10,000 cells and Verilator's default two C++ groups for the one
model. The Yosys script that the one-pass rewrite replaced took 78 s and
2.1 GB on ``aby_sched``.

Continuous integration
----------------------

``.ci/run`` installs the packages and runs ``make lint elab``, then
``make test`` with ``make formal`` beside it, then ``make mutants``, with as
many jobs as ``nproc`` gives. On a clean clone of this tree's code on 8
cores with an empty HOME and nothing else running, it passed in 1,062 s. The
package installation, lint and elaboration took 81 s, ``make test`` took
719 s with ``make formal`` beside it (both done at 800 s), and ``make
mutants`` took the rest (29 of 30 killed, M18 waived). It has not been timed on a 2-core machine.

Where things are
----------------

.. csv-table::
   :header: "folder", "contents"

   "``dv/unit/``", "unit testbenches"
   "``dv/tb/``, ``dv/model/``", "top-level testbench with its probes, and the C reference model over DPI"
   "``dv/gen/``", "random program generator and the DEAD-hint liveness check"
   "``dv/tests/cases/``", "kernels and test cases written for the project, with the measurement cases in ``measure/`` and the qemu cross-check programs in ``isa/``"
   "``dv/formal/``", "SymbiYosys harnesses and tasks"
   "``dv/coverage/``", "coverage report script, cover points and exclusions"
   "``dv/gate/``", "netlist rewrite for simulation, its cell models and check, gate-level testbenches and the fakeram simulation model"
   "``dv/mutants/``", "table of deliberate test bugs"
   "``dv/model_check/``", "Murphi model of the L1 protocol"
