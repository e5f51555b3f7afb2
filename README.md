# Aboyne-SM

Aboyne-SM is a SIMT streaming multiprocessor for a GPU compute die, written in
SystemVerilog. It runs warps of 32 RV32IMF threads with a SIMT extension, and
it is built around register-file energy: a register file cache (RFC) with
liveness hints sits in front of a banked main register file (MRF), and a
two-level warp scheduler keeps only a few warps active. The outside is one
AXI4 master toward the L2 (256-bit data, 64 reads outstanding), one AXI4-Lite
slave for the host and one interrupt line. There are two builds from one RTL
tree: the large build (32 lanes, 48 warps) and the small build (16 lanes
issuing a 32-thread warp over two beats, 16 warps).

```
            AXI4-Lite                                   irq
                |                                        ^
       +--------v----------------------------------------+------+
       | aby_ctrl  registers, kernel queue, CTA dispatch,       |
       |           faults, debug, counters                      |
       +---+-----------------+---------------------------+------+
           | launch          | context                   | hidden register
   +-------v------+   +------v-------+   +----------+    |
   | aby_fetch    |-->| aby_sched    |<--| aby_simt |    |
   | I-cache,     |   | pools, issue,|   | stacks,  |    |
   | decode,      |   | scoreboard   |   | barriers |    |
   | buffers      |   +------+-------+   +----^-----+    |
   +--^-----------+          | issue          | branch   |
      |               +------v----------------+----------v------+
      |               | aby_rfc (R, W) -> aby_mrf (write queue, |
      |               | banks, collectors, dispatch)            |
      |               +--+----------+----------+-----------+----+
      |                  |          |          |           |
      |              aby_alu    aby_fpu     aby_div     aby_lsu ---- shared memory
      |                                                    |
      |   instruction fills                         +------v------+
      +---------------------------------------------+ aby_l1d     |
                                                    | L1, MSHRs   |
                                                    +------+------+
                                                           |
                                                     AXI4 master
```

The architecture, the microarchitecture (unit boundaries), the instruction
set, the host interface and the design review are in `doc/`.

## Features

Every unit below is built and passes its own testbench on both builds
(`make test-unit`), and the whole SM runs the kernel suite, the directed cases
and the random programs on both builds against the reference model
(`make test-top`).

- Fetch and decode: 16 KB 4-way instruction cache with two data banks, two
  warps fetched a cycle, decoder for RV32IMF, Zicsr (`fcsr`, `frm`, `fflags`),
  FENCE, AMO*.W, AMOCAS.W and the SIMT extension, illegal-encoding and
  register-allocation checks, two-entry buffer per warp.
- Scheduler: pending and active pools (active limit 2 to 48, or 2 to 16),
  scoreboard over 64 registers with long-latency marks, greedy-then-oldest
  issue with a 64-cycle starvation bound (overdue warps least recently issued
  first), two issue slots in the large build, demotion and promotion with RFC
  flushes, an exact short-latency count from the load-store unit's address
  check, oldest and overdue pickers working from a registered ready set,
  forced demotions of warps active for 64 cycles while ready pending warps
  starve and no warp has been promoted for 64 cycles, CSR serialization, exit and kill after drain, debug halt,
  issue and promotion bounds stated as formulas and checked in every test.
- SIMT control: 16-entry reconvergence stack per warp with overflow fault,
  divergent branches (backward branches run the fall-through lanes first),
  JALR groups, PRED, SSY/SYNC, EXIT, per-CTA barriers, misaligned-target
  faults.
- Register file cache: 8 (4) slots of 6 entries per thread, destination match
  at write-back, entries that hold part of a register (results under a
  partial mask allocate, a read that needs other threads merges through the
  write queue), FIFO victims that never take an entry written in the same
  cycle, entries freed at their DEAD hint with elided-write counting,
  demotion flush, bypass.
- Main register file: 32 (8) banks of four 256 x 32 macros, per-warp carve-out,
  written bits, one write queue searched by reads that retires one write per
  logical bank a cycle in per-register order, four collectors,
  bank arbitration with conflict counting, direct dispatch without a
  collector.
- Integer lanes (two stages, per-lane clock gates), divider (integer and
  correctly rounded FDIV/FSQRT), FP lanes (four-stage FMA with all rounding
  modes and flags, compare, convert, move), 8 (4) SFU lanes (reciprocal,
  reciprocal square root, log2, exp2) taking one beat a cycle, per-thread
  `fcsr`.
- Load-store: address checks before any access, coalescer, 64 KB (16 KB)
  shared memory in 32 (16) banks with broadcast and replay, shared atomics.
- L1 and memory interface: 32 KB (8 KB) 4-way L1, 64 (16) MSHRs with merging,
  four line fill buffers, a queue for direct R beats, same-line ordering,
  exclusive-pair global atomics with four line sequences in flight, FENCE,
  instruction fills through the MSHR file, bus errors of stores and
  instruction fills recorded as faults.
- Control: AXI4-Lite registers (`include/aby_sm_regs.h`), four-entry kernel
  queue with launch validation, CTA dispatch with register, shared-memory and
  warp-slot accounting, fault record, debug reads, fourteen 64-bit counters
  (shared-memory replays and FMA issues among them), interrupt.

## Build and test

The flow uses Verilator 5, slang, Yosys with `read_slang`, SymbiYosys,
Python 3 with `softfloatpy`, `gcc-riscv64-unknown-elf` for the kernels and
`qemu-user` for the instruction-set cross-check. `.ci/run` installs the
packages and runs these targets in this order:

```
make lint       # Verilator -Wall and slang on both builds
make elab       # Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net
make test       # unit testbenches, top-level tests, qemu cross-check, measured targets
make coverage   # line, branch and cover-point coverage over make test's cases, both builds
make mutants    # the deliberate test bugs of dv/mutants/table.tsv, each on a copy
make formal     # SymbiYosys proofs at 4 warps and 2 lanes (rtl/cfg/formal)
```

Other targets, outside CI:

```
make unit BUILD=large TEST=regpath   # one unit testbench
make -f dv/top.mk BUILDS="small" TOP_TESTS="saxpy"   # chosen top-level cases
make measure BUILDS=large            # targets 1 to 3 on the measurement cases
make random SEEDS=100-199            # random programs of a seed range on both builds
make isa-check                       # single-thread kernels against qemu-riscv32
make model                           # Murphi model of the L1's same-line ordering and MSHR rules
make synth                           # ASAP7 synthesis and slow-corner timing, then make synth-table
make gate-sim                        # synthesized small build: saxpy, and reset from unknown state
make lane-timing                     # slow-corner timing of the FP lane modules at 2.5 ns
```

`make synth` runs the stock OpenROAD flow's synthesis step from one
configuration and one SDC (`syn/config.mk`, `syn/constraints.sdc`, a 2,500 ps
clock and separate minimum and maximum delays on every port). The small build
is synthesized whole and the large build unit by unit at full size, each unit
with its interface ports flattened and 500 ps boundary delays.

`make gate-sim` runs the small build's netlist. Yosys first replaces every
cell with its logic (`dv/gate/aby_gate_expand.tcl`), because Verilator 5.052
takes time quadratic in the number of cell instances of a module, and the
platform's flop, latch and clock-gate models are replaced by
`dv/gate/aby_gate_cells.v`, because Verilator rejects their UDPs and their
flops never load in Icarus. `gate-saxpy` compares the whole final memory with
a reference-model run of the case, because a netlist has no retire monitor.

Spike is not served by any package here. `qemu-riscv32` from Debian's
`qemu-user` is an RV32IMF implementation written independently of this
project, so it stands in for Spike: `make isa-check` runs single-thread
kernels (no SIMT instructions, IDs passed as arguments) on it with a register
dump before every instruction and compares every integer and FP register and
`fcsr` with the reference model's trace.

Random programs run 8 seeds a build in CI. The generator
(`dv/gen/aby_randgen.py`) weights nested divergence, loops with per-lane trip
counts, PRED, JALR groups, barriers, shared and global atomics, FCSR traffic,
DEAD hints, injected faults and bus errors, as described in
`dv/tests/cases/README.rst`.

## Measured results

Figures are from the make target named beside each, run on this tree unless
the row says otherwise. The customer's targets 1 to 3 are in the second
table.

| result | figure | make target |
|---|---|---|
| unit testbenches, both builds | 22 of 22 pass (11 units) | `make test-unit` |
| top-level tests against the reference model, both builds | 101 of 101 runs pass (51 large, 50 small), none listed as a known failure; the reference model alone passes all 114 of its runs, the DEAD-hint liveness check of the six suite kernels among them | `make test-top` |
| random programs outside CI, on this tree's testbench and the RTL before this tree's timing restructures (L1, load-store unit, RFC, MRF, fetch, scheduler halt flush) | small: seeds 9 to 115, 107 of 107 pass; large: seeds 9 to 12, 4 of 4 (the rest of the large range did not run); stress variants on the small build (faults in CTAs of 2 to 7 warps, wide CTAs with atomics, depth-8 divergence, partial warps, FCSR traffic, bus errors), 24 of 24 pass | `make random SEEDS=9-200` (stopped after small seed 78), `make -f dv/top.mk random BUILDS=small SEEDS=79-200` (stopped after seed 115) and `BUILDS=large SEEDS=9-200` (stopped after seed 12), `dv/tests/run_case` with generator flags |
| random programs outside CI, earlier trees | large: seeds 25 to 120, 96 of 96 pass on the tree before the scheduler, RFC and instruction-fill changes of this tree; small: seeds 1 to 120 with the current generator, 130 of 130 runs pass (with the kernel and fault cases) on the tree before the scheduler and RFC changes; stress variants (faults in CTAs of 2 to 7 warps, wide CTAs with atomics, depth-7 divergence, partial warps, FCSR traffic, bus errors, long loops) 26 of 26 large and 77 of 78 small, the failure being the instruction-fill error fixed in this tree | `make random SEEDS=25-120`, `make -f dv/top.mk random RANDGEN_FLAGS=...` |
| single-thread kernels against qemu-riscv32 | 6 of 6 programs agree register by register | `make isa-check` |
| coverage of `rtl/` over the unit tests and every top-level case of `make test`, both builds (123 runs) | 98.5% of line points and 99.5% of branches (lowest unit `aby_fetch`, 96.8% of lines), with one exclusion (see the known issues); 16 of 16 cover points hit, the five corner cases of the requirements and a full MRF write queue among them; 1,046 s with 8 jobs | `make coverage` |
| deliberate test bugs | 29 of 30 killed, M18 waived as equivalent | `make mutants` |
| proofs at 4 warps and 2 lanes | pool conservation, the issue bound and the promotion bound proved unbounded by k-induction (135 s, 7 s and 42 s) | `make formal` |
| SFU error, worst over a dense sweep (limit 2 ulp) | FRCP 0.877, FRSQRT 0.562, FLOG2 0.542, FEXP2 0.989 ulp | `make unit TEST=sfu` |
| SFU throughput | 64 back-to-back beats in 265 cycles | `make unit TEST=sfu` |
| MRF write queue at two results a cycle under bypass | large 1.89 writes retired a cycle with no write-back stall (1.00 and 1,085 stall cycles with one retire a cycle) | `make unit TEST=regpath` |
| L1 streaming loads at a 200-cycle L2 latency | large 26.3, small 8.5 bytes a cycle (32 aimed for in the large build) | `make unit TEST=l1d` |
| L1 histogram atomics at a 200-cycle L2 latency | large 0.45, small 0.44 lanes a cycle (0.11 with one atomic at a time) | `make unit TEST=l1d` |
| L1 ordering model | 504,824 states, no error, no deadlock | `make model` |
| FP lane slack at 2,500 ps, one lane, ideal clock | FMA +616.7 ps, compare/convert +1,260.9 ps, SFU +457.8 ps | `make lane-timing` |
| synthesis at 2,500 ps, ASAP7 slow corner, no wire delay, large build, unit by unit (worst setup slack; cells, flops, macros) | `aby_mrf` +591.2 ps (789,214; 31,513; 128), `aby_l1d` +264.2 ps (651,593; 41,919; 39), `aby_lsu` +579.7 ps (399,167; 22,580; 64), `aby_fetch` +214.1 ps (155,282; 17,852; 16), `aby_ctrl` +989.8 ps (66,332; 6,723; 0), `aby_simt` +545.9 ps (133,170; 12,360; 9), `aby_fpu` +369.8 ps (752,085; 43,257; 0), `aby_div` +947.0 ps (51,092; 4,771; 0), `aby_alu` +248.1 ps (318,577; 6,848; 0), `aby_rfc` -2,168.2 ps (872,283; 53,115; 0), `aby_sched` -580.1 ps (169,087; 19,001; 0); the small build not finished | `make synth` (one unit: `make synth SYN_SMALL= SYN_LARGE=<unit>`) |

The targets were measured by `make measure` on the measurement cases of
`dv/tests/cases/measure`, each run against a fixed 200-cycle L2 with no
backpressure, with the counters read back over AXI4-Lite. Target 1 compares
the default run with the same run under RFC bypass, target 2 compares the
default active limit (8, small build 4) with all warps active (48, small
build 16), and target 3 is the FMA-issue counter over the cycle counter.

| kernel | build | MRF reads fall (35% aimed) | MRF writes fall (45% aimed) | cycles over all-active (5% at most) | FMA issue (85% aimed) |
|---|---|---|---|---|---|
| mbitonic | large | 34.6% | 31.0% | 13.7% | |
| mhistogram | large | 50.3% | 33.4% | 20.2% | |
| mreduction | large | 56.7% | 39.4% | 34.6% | |
| msaxpy | large | 52.5% | 42.0% | 1.6% | |
| msgemm | large | 9.8% | 4.4% | -1.8% | 15.1% |
| msgemm4x4 | large | | | | 24.0% |
| mstencil | large | 51.6% | 43.2% | 4.0% | |
| suite | large | 22.6% | 17.6% | | |
| mbitonic | small | 30.7% | 23.2% | 50.1% | |
| mhistogram | small | 46.8% | 33.0% | 24.2% | |
| mreduction | small | 51.4% | 33.0% | 68.0% | |
| msaxpy | small | 44.5% | 39.7% | 35.5% | |
| msgemm_small | small | 19.9% | 6.4% | 6.3% | 8.9% |
| msgemm4x4_small | small | | | | 13.9% |
| mstencil | small | 44.8% | 39.4% | 29.9% | |
| suite | small | 26.6% | 15.6% | | |

`msgemm` and `msgemm_small` fill every warp slot (48 and 16) at about 21
registers a thread, so they use a 2 x 4 register tile and serve targets 1
and 2. `msgemm4x4` and `msgemm4x4_small` use the 4 x 4 tile with 32
registers a warp (32 and 8 resident warps), double-buffered shared-memory
tiles and early next-tile loads. They run at the default active limit only
and carry target 3, and they are left out of the suite totals.

## Known issues

Each line is a missed target, a feature not yet built or a weakness found by
a test, a probe or by reading, with its reason. Failing top-level tests would
be listed in `dv/tests/known_failures.txt`, which is empty now.

- Target 1 is missed on both builds. Over the suite, MRF reads fall 22.6%
  (large) and 26.6% (small) against 35%, and writes 17.6% and 15.6% against
  45%. Four large-build kernels now meet the read figure, none the write
  figure, and SGEMM is the worst (9.8% and 4.4%). Two attempts were made: RFC
  entries that hold part of a register, with entries freed at their DEAD hint
  and a late RFC slot for a warp promoted while every slot was taken, and a
  forced-demotion rule that waits until the pool stops turning over. A profile of the large build before the second
  attempt put most of the remaining MRF traffic on demotion flushes, the
  reads that follow them, and global-load data, which goes to the MRF by
  design. Live evictions were almost nil, so six entries are enough between
  demotions. The reference paper's policy gives the same traffic, because it
  also writes back at demotion and allocates on writes only. Meeting the
  target needs far fewer demotions or an RFC fill on a read miss, a new
  MRF-to-RFC path that has not been designed.
- Target 2 is missed by `mbitonic` (13.7%), `mhistogram` (20.2%) and
  `mreduction` (34.6%) in the large build, and by all six kernels in the small
  build (6.3% to 68.0% at 4 against 16 active). A probe bound to the
  scheduler showed that at an active limit of 8 about 3 of the active warps
  wait on a control instruction's resolution and 1 on an instruction-buffer
  refill, which 8 warps cannot hide, and that demotions wait for the
  load-store unit's in-order address check. The registered ready set that
  closed the scheduler's timing adds a cycle for a warp whose head has just
  arrived from fetch or whose control instruction has just resolved, which
  made `mbitonic` and most small-build kernels slower. Two attempts were made
  (the registered set with this cycle's completions folded in, and the
  forced-demotion rule).
- Target 3 is missed: 24.0% of cycles issue an FMA in the large build and
  13.9% in the small build (15.1% and 8.9% for the 48-warp SGEMM). It is
  reported on
  `msgemm4x4`, the 4 x 4 register tile the requirements describe, at 32
  registers a warp and so 32 resident warps. The load-store unit takes one
  memory instruction at a time, about 7 cycles each in the large build, and
  was busy in 99% of the cycles of a probed run, which caps FMA issue near
  25%. In the small build a warp FMA holds the FP lanes for two cycles, so
  the figure cannot exceed 50% there. Two attempts at the operand collectors
  (a hand-off to the dispatch registers) raised the rate by 0.2 points and
  were left out of the design. A pipelined shared-load path taking a new
  instruction about every two cycles is needed before the collectors and
  forced demotions become the limits.
- `aby_rfc` misses 2,500 ps by 2,168 ps (`make synth`, large build, 872,283
  cells). Its worst paths run from the instruction held at R
  (`operand.inst`) to the data of write-queue port 0, 105 cells deep. The
  flattened netlist does not name the logic between, which must include the
  source match, the R-stage write-back choice (a merge or a load's spill), the
  write-queue grant count and the port's entry select. Two attempts were
  made: the data array in one module per slot, which brought the unit from
  1,813,336 cells that could not be timed to a timed netlist, and eight read
  ports a slot instead of thirteen, with victims, tag hits and write-queue
  grants computed side by side instead of port after port. Closing the
  remaining paths needs a pipeline stage on the RFC's side of the write
  queue and on the source read. A plan to read the source data in the cycle
  after R was reviewed and not built. The review found a combinational loop
  through the victim exclusion of firing lanes, stale operands from a
  collector that dispatches before its data is captured, and half the
  dispatch throughput, besides costing every all-hit instruction a cycle.
- `make synth` maps with `syn/abc_fast.script` (one `&nf` pass, no choice
  computation) in place of the flow's area script, because the choice step did
  not finish on the register-path and L1 units in an hour. The slacks are
  somewhat pessimistic for it (about 9% more delay on an integer lane) and
  optimistic for the lack of placement, wire delay and clock skew.
- `aby_sched` misses 2,500 ps by 580 ps (`make synth`, large build). Its worst
  paths run from the instruction-buffer head port (`ibuf.head`) through the
  pick and issue into the scoreboard's `busy` and `long_latency` bits, 58 to
  60 cells deep. The tree before the halt-flush demotion condition gives the
  same -580.1 ps, and the unit had +459 ps on an earlier tree, before the
  change that shares the terms of the current and next-cycle ready bits and
  moves the warp one-hot encoder into the package, so that change is the
  likely cause. It has not been confirmed or fixed.
- The small build has not been
  synthesized with the RFC split, so `make gate-sim` has not run on an
  `aby_sm` netlist. Its testbenches were checked on stand-ins only (the RTL
  with the fakeram models passes `gate-saxpy` in 8,705 cycles, and stub
  modules with an unreset or Z output fail `gate-reset`). `make pnr` is not
  built.
- Each unit is timed on its own with 500 ps of its neighbour's logic on every
  port. The data-memory request from the load-store unit's lead-lane select
  and line compares through the L1's accept decision and back is the boundary
  where that is least safe, and it is timed only by a synthesis of the whole
  SM, which has not run.
- Do not pass `-t` in `YOSYS_FLAGS` to `make synth`: the flow reads module
  lists back from Yosys output, and the timestamps make it fail with "module
  not found".
- Yosys 0.69 crashes in `fsm_extract` on the flat small SM, so the flattened
  synthesis pass runs with `-nofsm`.
- Register coherence is not proved. The harness tracks one warp, register
  and thread chosen by the solver and splits the induction into five parts.
  `regpath:order`, `regpath:lemmas` and `regpath:entry` pass unbounded (193 s,
  263 s and 58 s on a loaded machine), but `regpath:view` and `regpath:prove`,
  the parts that cover the write queue, the banks and the reads themselves,
  did not finish their inductive step in 24 minutes. No regpath task is in
  `make formal`, so the property is checked only by `aby_mrf_coherence_checker`
  in the top-level simulations. A planted fault in the RFC's beat-to-thread
  map fails `regpath:entry` in 29 s, but no bounded trace from reset has been
  found for it yet.
- A demotion waits for every memory instruction of the warp until the
  load-store unit has checked it, and the unit checks in order, so behind a
  global atomic or a store that spans 32 lines a demotion can take hundreds to
  thousands of cycles.
- Scattered per-thread stores are slow, because each store holds the
  load-store unit until the L1 has taken all of its lines. Random programs get
  a 1,000,000-cycle watchdog (one took 622,007 cycles for 8,091 warp
  instructions), and `regs_max` a 400,000-cycle one (257,897 cycles on the
  small build).
- L1 streaming loads reach 26.3 bytes a cycle in the large build against the
  32 the MSHRs are sized for, because lines that find no fill buffer still cost
  the array port four beat writes and a read.
- Global atomics of one line take one exclusive round trip each, so a
  histogram whose bins fit in two lines has at most two sequences in flight.
- The divider holds one warp instruction at a time (radix 2, about 142 cycles
  a full warp in the large build).
- The counter cross-check at the end of every top-level test compares cycles,
  issue slots, RFC hits and misses, L1 hits and misses, FMA issues and
  shared-memory replays exactly, MRF reads and writes within bounds from the
  MRF's RAM accesses, and demotions and elided writes within bounds. Elided
  writes have only an upper bound, one for each register named by an issued
  DEAD hint, because an RFC entry that holds some threads of a register is
  elided on its own, so one register can be elided once on each side of a
  divergent branch. Bank conflicts are not cross-checked, because neither the
  specification nor any interface fixes when a collector requests a read.
- In random programs with a fault, a store of the killed CTA still in flight
  at the kill is checked only to leave its own or an older value, and words
  touched by an atomic in flight are left out of the final memory comparison.
  The older-value branch of that check has not been seen to fire.
- The register-path review asked for a directed test of an R lane held while
  the other lane's DEAD of the same warp fires. It is not written; the rule
  is checked by an `aby_rfc_checker` assertion and the random streams.
- Verilator 5.052 does not count the line point of a `case` arm that is a
  `return`, so `make coverage` excludes the line points of the shared-atomic
  arms in `aby_lsu_smem.sv` with that reason. Their branch points count and
  are hit. The same effect leaves a few line points of `aby_fpu_fma`,
  `aby_fpu_misc` and `aby_fetch_decode` shown unhit, without an exclusion.
- M18 of the deliberate test bugs is waived as equivalent.
- Each top-level run has a 900 s wall-clock limit besides its cycle
  watchdog. On a machine at a load average near 30, the large build's
  `random_3`, `random_5` and `regs_max` passed it while still making progress
  (`random_5` took 741 s alone there, against 157 s in `.ci/run` on a quiet
  machine), so a loaded host can fail them without a design fault.
- `.ci/run` took 4,534 s (about 75 minutes) on a clean clone of this tree
  on 8 cores, while four single-threaded synthesis runs shared the machine,
  against the half hour aimed for. The tree before took 3,020 s on a quiet
  machine. `make coverage` took 1,046 s of it and `make formal` 184 s, and
  most of the rest went to `make test`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `aby_large.f`, `aby_small.f` and `aby_checkers.f` file lists |
| `rtl/cfg/` | configuration packages of the two builds and of the formal proofs |
| `dv/unit/` | unit testbenches |
| `dv/tb/`, `dv/model/` | top-level testbench and the C reference model over DPI |
| `dv/gen/` | random program generator and the DEAD-hint liveness check |
| `dv/tests/cases/` | kernels and test cases written for the project, with the measurement cases in `measure/` and the qemu cross-check programs in `isa/` |
| `dv/formal/` | SymbiYosys harnesses and tasks |
| `dv/coverage/` | coverage scripts, cover points and exclusions |
| `dv/gate/` | gate-level testbenches and the fakeram simulation model |
| `dv/mutants/` | table of deliberate test bugs |
| `dv/model_check/` | Murphi model of the L1 protocol |
| `doc/` | specification (reStructuredText) |
| `include/` | host register header |
| `syn/` | elaboration, synthesis configuration and SDC, timing and table scripts |
| `scripts/` | measurement table, mutant runner and the SFU table generator |
