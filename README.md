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

Every unit below is built and passes its own testbench on both builds, and
the whole SM runs the kernel suite, the directed cases and the random
programs on both builds against the reference model, both in `make test`.
No top-level test is listed as a known failure.

- Fetch and decode: 16 KB 4-way instruction cache with two data banks, two
  warps fetched a cycle, decoder for RV32IMF, Zicsr (`fcsr`, `frm`, `fflags`),
  FENCE, AMO*.W, AMOCAS.W and the SIMT extension, illegal-encoding and
  register-allocation checks, two-entry buffer per warp whose second entry
  holds a static guess behind a control instruction (the target of a JAL or a
  backward branch, otherwise the fall-through), issued in the cycle after
  resolution when the resolved PC matches.
- Scheduler: pending and active pools (active limit 2 to 48, or 2 to 16),
  scoreboard over 64 registers with long-latency marks, greedy-then-oldest
  issue with a 64-cycle starvation bound (overdue warps least recently issued
  first), two issue slots in the large build, demotion and promotion with RFC
  flushes, an exact short-latency count from the load-store unit's address
  check, up to two integer, FP or divide instructions issued behind a warp's
  own unchecked memory instruction and discarded at the RFC if its check
  faults, pickers on the same-cycle ready bits (a warp issues in the cycle
  its head arrives or the cycle after its control instruction resolves),
  lazy barrier demotion (a barrier waiter keeps its place and RFC slot until
  a pending warp that could be promoted finds the pool full), forced demotions of warps active for 64 cycles while ready pending warps
  starve and no warp has been promoted for 64 cycles, CSR serialization, exit and kill after drain, debug halt,
  issue and promotion bounds stated as formulas and checked in every test.
- SIMT control: 16-entry reconvergence stack per warp with overflow fault,
  divergent branches (backward branches run the fall-through lanes first),
  JALR groups, PRED, SSY/SYNC, EXIT, per-CTA barriers, misaligned-target
  faults. Branch outcomes leave the integer lanes from their first stage.
- Register file cache: 8 (4) slots of 6 entries per thread, a two-stage read
  (R1 registers the source match, R2 reads by the registered entry, with the
  matched entries pinned until R2 acts), destination match at write-back, entries that hold part of a register (results under a
  partial mask allocate, a read that needs other threads merges through the
  write queue), FIFO victims that never take an entry written in the same
  cycle, entries freed at their DEAD hint with elided-write counting,
  demotion flush, bypass, global-load data written at W like other results
  when the load-store unit returns it through write-back.
- Main register file: 32 (8) banks of four 256 x 32 macros, per-warp carve-out,
  written bits, one write queue searched by reads that retires one write per
  logical bank a cycle in per-register order, four collectors that
  dispatch in the cycle their last bank reads return,
  bank arbitration with conflict counting, direct dispatch without a
  collector.
- Integer lanes (two stages, per-lane clock gates), divider (integer and
  correctly rounded FDIV/FSQRT), FP lanes (four-stage FMA with all rounding
  modes and flags, compare, convert, move), 8 (4) SFU lanes (reciprocal,
  reciprocal square root, log2, exp2) taking one beat a cycle, per-thread
  `fcsr`.
- Load-store: a pipeline that takes a warp memory instruction every cycle
  (every two cycles in the small build) and reports its address checks
  exactly two cycles later, then an in-order shared queue and an in-order
  global queue, 64 return tags, a coalescer sending one line request a
  cycle, one held result register that returns a global load whose threads
  share one line through write-back with its data (other global load and
  atomic data goes to the MRF write queue), stores done once the L1 has
  taken their lines, 64 KB (16 KB) shared
  memory in 32 (16) banks with broadcast and replay, shared atomics.
- L1 and memory interface: 32 KB (8 KB) 4-way L1, 64 (16) MSHRs with merging,
  eight (four) line fill buffers, hits, merges, misses and store lines taken
  every cycle, a queue for direct R beats, same-line ordering,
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
packages and runs these targets, with as many jobs as `nproc` gives:

```
make lint elab  # Verilator -Wall and slang, and Yosys elaboration (no latch, loop, undriven or multiply driven net), both builds
make test       # unit testbenches and top-level tests of both builds, each simulator built once with coverage,
                # then the qemu cross-check and the coverage report of those same runs
make formal     # SymbiYosys proofs at 4 warps and 2 lanes (rtl/cfg/formal), run beside make test
make mutants    # the deliberate test bugs of dv/mutants/table.tsv, each on a copy
```

`make coverage` reports the coverage data of the last `make test` again.
The measured targets (`make measure`), synthesis and layout are outside CI.

Other targets, outside CI:

```
make unit BUILD=large TEST=regpath   # one unit testbench
make -f dv/top.mk BUILDS="small" TOP_TESTS="saxpy"   # chosen top-level cases
make measure BUILDS=large            # targets 1 to 3 on the measurement cases
make random SEEDS=100-199            # random programs of a seed range on both builds
make isa-check                       # single-thread kernels against qemu-riscv32
make model                           # Murphi model of the L1's same-line ordering and MSHR rules
make synth                           # ASAP7 synthesis and slow-corner timing, then make synth-table
make pnr PNR_BUILD=layout PNR_TOP=aby_sm   # placement and routing with the stock flow, then make pnr-table
make gate-sim                        # synthesized small build: cell check, saxpy, reset from unknown state
make lane-timing                     # slow-corner timing of the FP lane modules at 2.5 ns
```

`make synth` runs the stock OpenROAD flow's synthesis step from one
configuration and one SDC (`syn/config.mk`, `syn/constraints.sdc`, a 2,500 ps
clock and separate minimum and maximum delays on every port). The small build
is synthesized whole and the large build unit by unit at full size, each unit
with its interface ports flattened and 500 ps boundary delays.
`STA_REPAIR=0` times a netlist without the repair step, keeping ABC's buffers
and buffering only the ports, and its report and table row say so.
`SYN_REUSE=1` times the netlist of an earlier run again without synthesizing
it, for example `make synth SYN_SMALL=aby_sm SYN_LARGE= SYN_REUSE=1
STA_REPAIR=0`. `STA_ENGINE=opensta` times the netlist in OpenSTA alone, with
the Liberty files, the netlist and the SDC and no OpenROAD database, so
nothing is buffered and the ports are driven and loaded as the SDC says.
Either engine runs under a memory guard of `STA_MEMORY_GB` (20 by default),
and `sta.log` records the last stage reached and the peak. `SYN_TIMING=0`
stops after synthesis, for a netlist wanted only for gate-level simulation.

`make pnr` takes one top through the stock flow (`syn/pnr.sh`) from the same
configuration and SDC, with placement and routing settings added, setup timed
at the WC corner and hold at the BC corner. Each run has a wall-clock and a
memory limit (`PNR_TIME_LIMIT`, `PNR_MEMORY_GB`) and records in
`pnr_status.txt` the stage it reached, its peak memory and what stopped it.
`make pnr-table` reads the flow's reports and the run's status into one
table (area, utilization, macros, setup WNS and TNS, hold WNS, DRC count,
power, run time, peak memory) and fails on a missing section. For a run that
did not finish it prints the stop, the run time, the peak memory and the
figures of the last stage it completed from the flow's metrics, then fails. `PNR_BUILD=small` selects the whole small build,
`PNR_BUILD=layout` the reduced configuration of `rtl/cfg/layout` and
`PNR_BUILD=narrow` the smaller one of `rtl/cfg/narrow` (see Layout of the
units under Measured results).

`make gate-sim` runs the small build's netlist in three steps. `make
gate-cells` checks the cell rewrites described below. `make gate-saxpy` runs
one top-level case (`GATE_CASE`, saxpy by default) in Icarus and compares
the whole final memory with a reference-model run of the case, because a
netlist has no retire monitor. `make gate-reset` starts the netlist from
unknown state in Icarus and checks that every control output is known from
the last reset cycle on, for 33 cycles. Each step prints its wall-clock time
and peak memory.

Icarus has no DPI, so the case goes through files. `dv/gate/aby_gate_case.c`
writes the case's global window (one 256-bit bus beat a line) and its launch
registers before the run, and after it reads the window back and checks it
against the model as the Verilator testbench does. The Icarus testbench
(`dv/gate/tb_aby_gate_icarus.v`) holds the window in an array behind an
in-order AXI4 slave with a 20-cycle read latency and an exclusive monitor,
launches the kernel, waits for idle and checks `K_DONE` and `FAULT_CAUSE`. A
bus access outside the window, a host access that times out, or a run past
the case's cycle limit (200,000 cycles unless the case sets one, or
`GATE_MAX_CYCLES`) fails the run. The testbench takes only cases of one
accepted launch with no settings registers. The netlist built for it starts
every flop, latch and RAM word at zero (`GATE_ZERO_START=1`, the default),
because from unknown state the run did not finish (see the known issues),
and the start from unknown is what `make gate-reset` checks. On the RTL of
the small build (built with Verilator, the bound checkers included) saxpy
passes in 7,115 cycles. `GATE_SIM=verilator` runs the case in Verilator with
the DPI testbench instead (`dv/gate/tb_aby_gate.sv`).

Neither tool takes the platform's cell models (Verilator rejects their UDPs,
and their flops never load in Icarus), so `dv/gate/aby_gate_expand.py`
rewrites the netlist first. For Verilator every combinational cell becomes an
assignment of its Liberty function and every flop, latch and clock gate the
logic of `dv/gate/aby_gate_cells.v`. For Icarus every cell becomes a UDP
instead, with the sequential ones from `dv/gate/aby_gate_primitives.v`. A
combinational UDP lists the prime implicants of its output and of the
output's complement, so it gives a known output wherever every completion of
its unknown inputs agrees. That is less pessimistic than the assignment, and
it is what a reset check needs. `make gate-cells` proves every assignment
equal to Yosys's reading of the Liberty files and runs both forms of every
cell side by side in Icarus, each combinational cell over all input vectors
with up to two unknown inputs and the sequential cells over 4,000 random
steps from unknown state.

The rewrite runs in one pass over the netlist text. The Yosys script it
replaces flattened the library cells in memory at about 12 KB a cell, which
would be 34 GB for the whole small build's 2.8 million cells.
`GATE_BLOCK_CELLS` (20,000 by default) marks every module of at least that
many cells as a hierarchical block, which Verilator compiles on its own and
links, so the C++ compilers stay small. Verilator's first pass still reads
the whole netlist. The block build has been checked on unit netlists, and the
saxpy testbench builds and passes with blocks on the RTL of the small build
(`aby_sched_age` as a block, built by hand with the `make gate-saxpy` flags),
but not yet on a netlist. `GATE_BLOCK_CELLS=0` builds one model. Verilator
hands every block's own process all the source files of the command line,
and on the `aby_ctrl` netlist with each module in its own file, found
through `-y`, every block process still read all four modules, because the
testbench file it is given instantiates the top. The top cannot be left to
`-y` either, since `--top-module` is not looked up there.

`make gate-cost` measures every build step on any synthesized top, and with
`GATE_COMPARE=1` it also checks the block build against one model over 3,000
cycles of random inputs. The figures below are wall-clock times and peak
memory on the shared 8-core machine.

| step | `aby_ctrl`, large (66,335 cells) | `aby_sched`, large (173,134 cells) | `aby_lsu_l1d`, small (1,024,520 cells) | `aby_sm`, small (2,801,724 cells) |
|---|---:|---:|---:|---:|
| rewrite, either form | 5 s | 5 s | 23 to 32 s, 20 MB | 28 s, 16 MB |
| Icarus compile, UDPs | 3 s, 0.19 GB | 16 s, 0.58 GB | 93 s, 2.8 GB | 490 s, 8.1 GB |
| Icarus compile, assignments | | 149 s, 1.2 GB | | |
| `vvp` load, UDPs | 1 s, 0.05 GB | 6.5 s, 0.16 GB | 18 s, 0.74 GB | 60 s, 2.2 GB with the reset run |
| Verilator build with blocks, `-j 2` | 195 s, 0.41 GB | 516 s, 3.2 GB | ended by the out-of-memory killer after 225 s, first pass at 5.9 GB | not run |
| Verilator build as one model, `-j 2` | 136 s, 0.48 GB | 1,237 s, 4.4 GB | | |

The `aby_ctrl` column is `make gate-cost GATE_COMPARE=1 GATE_BLOCK_CELLS=3000
GATE_JOBS=2` on that unit's netlist, whose block build and one model agreed
over the 3,000 cycles (97 distinct output values). The `aby_lsu_l1d` column
is `make gate-cost GATE_JOBS=2`, and the `aby_sm` column is `make
gate-reset`. The `aby_sched` column was measured by running the same commands
by hand, with blocks of 10,000 cells and Verilator's default two C++ groups
for the one model. The replaced Yosys script took 78 s and 2.1 GB on it.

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
the row says otherwise. The customer's targets 1 to 3 and the probe tables
follow the first table.

| result | figure | make target |
|---|---|---|
| unit testbenches, both builds | 22 of 22 pass (11 units) | `make test` (in `.ci/run`) |
| top-level tests against the reference model, both builds | 199 of 199 runs of the SM pass (100 large, 99 small) and the reference model alone passes all 214 of its runs, with no test listed as a known failure: the random programs of seeds 1 to 8, the kernel suite, the directed cases, the 18 load cases of the held global-load path, the verification team's 14 cases of memory work beside FP issue, held loads under flushes, kills and exits and loads of the small build's second beat (`fp_issue_*`, `held_flush*`, `held_many*`, `held_kill_exit*`, `load_upper_beat*`, `bypass_load_upper_beat`, `load_line_split`), and `load_high_lanes` and `bypass_load_high_lanes` among them. Before the memory-bound limit and the return-path fix of design-review row G14, `atomic_fp_issue` and four runs of the `fp_issue_*` cases failed their FP-stall bound and `bypass_load_upper_beat` and `load_line_split` failed the small build's MRF write-counter check | `make -f dv/top.mk` (in `make test`, clean-clone `.ci/run` below) |
| top-level cases of the memory-bound limit (design-review rows C1 to C7), both builds, this tree's RTL | `atomic_fp_issue`, random programs 1 to 4, `sgemm_l2_200`, `histogram`, `histogram_limit2` (small build only), `saxpy`, `stencil`, `fault_younger_window`, `fence_mixed` and `load_demote`: 25 of 25 runs of the SM and 26 of 26 model runs pass; the 14 cases added by the verification team (the four `fp_issue_*` cases among them): 26 of 28 runs of the SM pass on the limit alone, the other 2 being the MRF write-counter cases that the return-path fix of row G14 makes pass, 28 of 28 model runs pass. Longest FP stall (bound 64) small / large: `atomic_fp_issue` 28 / 5 (416 / 10 before), `fp_issue_atomic_one` 16 / 5, `fp_issue_bank_storm` 22 / 3, `fp_issue_scatter` 32 / 11, `fp_issue_atomic_data` 30 / 4. The `sched` and `regpath` unit testbenches pass on both builds, and lint and elaboration pass | `make -f dv/top.mk BUILDS="small large" TOP_TESTS=<cases> MODEL_TESTS=<same>`; `make unit TEST=sched`, `make unit TEST=regpath`, `make lint elab` |
| random programs outside CI | large and small seeds 57 to 72 and 73 to 88, 64 of 64 runs of the SM pass against the model on this tree (the model alone 64 of 64); seeds 9 to 16, 16 of 16 runs of the SM pass against the model on this tree, and seeds 41 to 56, 32 of 32 runs, on this tree's RTL before a commit that only reformats two RTL files; seeds 17 to 40 (with their generator weights, faults and bus errors among them, twelve programs of 9 to 40 carrying one), 48 of 48 runs on the tree before the held global-load path and the checker rule of design-review row E5; the monitor rejects a third instruction issued past a warp's own fault | `make random SEEDS=57-72`, `make random SEEDS=73-88`, `make random SEEDS=9-16`, `make random SEEDS=9-24`, `make random SEEDS=25-40` |
| single-thread kernels against qemu-riscv32 | 6 of 6 programs agree register by register | `make isa-check` (in `make test`) |
| coverage of `rtl/` over the unit tests and top-level runs of `make test`, both builds | 98.7% of line points and 99.6% of branches (lowest unit `aby_fetch`, 97.0% of lines), with one exclusion (see the known issues); 16 of 16 cover points hit, the five corner cases of the requirements and a full MRF write queue among them | `make test` |
| deliberate test bugs | 29 of 30 killed, M18 waived as equivalent (its extra loop iteration indexes out of range) | `make mutants` |
| proofs at 4 warps and 2 lanes | pool conservation, the issue bound and the promotion bound (with lazy barrier demotion) proved unbounded by k-induction, 130 s, 6 s and 59 s in the clean-clone run below; the MRF half of register coherence (every read of the MRF returns the latest queued value, registers 0 to 7, with the RFC's rules as assumptions) proved unbounded by k-induction in two tasks, at the formal configuration's 4-place write queue (`mrfpath:facts` 18 s, `mrfpath:prove` 38 s in the clean-clone run) and, before the queue was reduced, at 8 places (19 s and 37 s); register coherence of the whole register path not proved for written values, bounded or unbounded: at 3 RFC entries a slot and a 4-place write queue `regpath:bmc` finds no counterexample on any path of up to 7 cycles (steps 0 to 6, 158 s in the clean-clone run), which holds no read of a value written by a unit (the first is at step 9 or 10, `reach_read`); a full write queue is reached at step 3 (`reach_full`) and the end of a full flush walk that met a full queue at step 8 (`reach_walk`), see the known issues | `make formal` |
| SFU error, worst over a dense sweep (limit 2 ulp) | FRCP 0.877, FRSQRT 0.562, FLOG2 0.542, FEXP2 0.989 ulp | `make unit TEST=sfu` |
| SFU throughput | 64 back-to-back beats in 265 cycles | `make unit TEST=sfu` |
| MRF write queue at two results a cycle under bypass | large 1.90 writes retired a cycle with no write-back stall | `make unit TEST=regpath` |
| shared loads, conflict-free stream | large 256 loads accepted in 256 cycles (1.000 a cycle), small 0.501 a cycle | `make unit TEST=lsu` |
| global loads on the load-store unit's MRF port whose threads of a line sit in one beat of the small build (design-review row G14) | every MRF register write of the unit testbench is checked to send its beats in order from beat 0, with four directed phases; `load_high_lanes` and `bypass_load_high_lanes` pass on both builds, and on a copy without the fix the unit testbench fails in the small build and `bypass_load_high_lanes` fails the counter cross-check there (6,848 RAM writes against at most 6,144 for 192 counted writes) | `make unit TEST=lsu`, `make -f dv/top.mk TOP_TESTS="load_high_lanes bypass_load_high_lanes"` |
| L1 streaming loads at a 200-cycle L2 latency, 256 lines | whole stream large 26.5, small 8.5 bytes a cycle; sustained after the first round trip large 31.9 of a 32.0 bound (R never held by the L1), small 10.8 | `make unit TEST=l1d` |
| L1 requests taken a cycle | hitting loads 1.00 (large) and 0.26 (small, 32 B a read), misses to distinct lines 1.00 and 1.00, streams of 4 store lines 1.00, of 32 store lines 0.22 | `make unit TEST=l1d` |
| L1 histogram atomics at a 200-cycle L2 latency | large 0.44, small 0.46 lanes a cycle | `make unit TEST=l1d` |
| static guess in the instruction buffer | a matching guess is at the head 1 cycle after resolution and a mismatch refills in 4 cycles at the least (both asserted); branch outcomes leave the integer lanes 1 cycle after acceptance and the redirect follows 2 cycles later | `make unit TEST=fetch`, `TEST=alu`, `TEST=simt` |
| L1 ordering model | 504,824 states, no error, no deadlock (tree before the eighth fill buffer, whose rules are unchanged) | `make model` |
| FP lane slack at 2,500 ps, one lane, ideal clock | FMA +616.7 ps, compare/convert +1,260.9 ps, SFU +457.8 ps | `make lane-timing` |
| synthesis at 2,500 ps, ASAP7 slow corner, no wire delay, large build, unit by unit (worst setup slack; cells, flops, macros) | `aby_rfc` -731.8 ps (1,230,540; 66,177; 0; -724.3 ps before the held global-load path), `aby_sched` +35.7 ps (174,050; 19,153; 0; +19.7 ps and 173,134 cells before the memory-bound limit), `aby_lsu` +628.8 ps (618,871; 51,291; 64; +657.2 ps with 598,199 cells and 50,193 flops before the held global-load path), `aby_fetch` +115.0 ps (172,113; 18,152; 16), `aby_simt` +545.9 ps (133,288; 12,360; 9), `aby_alu` +248.1 ps (320,396; 6,719; 0), `aby_l1d` +185.4 ps (685,793; 46,108; 39), `aby_mrf` +593.3 ps (851,296; 31,593; 128), `aby_ctrl` +989.8 ps (66,335; 6,723; 0); on the tree before, whose RTL of these units this tree keeps: `aby_fpu` +369.8 ps (752,085; 43,257; 0), `aby_div` +947.0 ps (51,092; 4,771; 0) | `make synth SYN_SMALL= SYN_LARGE=<unit>` |
| synthesis of the whole small build, RTL of commit ced70fa | 2,821,865 cells (191,705 flops, 204 clock gates, 82 fakeram macros) and 349,467 um2 after the flow's synthesis step, which took 43 min 13 s at 6.2 GB peak, then 1 min 36 s at 7.3 GB to write the flow's database; before the held global-load path, 2,801,724 cells and 347,551 um2 | `make synth SYN_SMALL=aby_sm SYN_LARGE= SYN_TIMING=0` |
| timing of the whole small build at 2,500 ps, slow corner, OpenSTA alone (ABC's buffers kept, nothing buffered or repaired, no wire delay), on the netlist of the row above | worst setup slack -1,782.5 ps, from the RFC's R-stage operand register to the enables of the MRF's write-queue entries (92 cells), and hold +47.9 ps; 831 s at 10.4 GB peak under a 12 GB guard; the paths across unit boundaries are in the table below | `make synth SYN_SMALL=aby_sm SYN_LARGE= SYN_REUSE=1 STA_ENGINE=opensta STA_MEMORY_GB=12` |
| reset of the whole small build's netlist from unknown state, in Icarus, on the netlist of commit ced70fa | passes: the 11 control outputs are known from the last reset cycle on for 33 cycles; rewrite as UDPs 23 s, compile 350 s at 8.2 GB, run 49 s at 2.2 GB (it also passed on the netlist before the held global-load path) | `make gate-reset` |
| saxpy on the whole small build's netlist, in Icarus, on the netlist of commit ced70fa | passes: the kernel ends in 7,115 cycles, the same count as the RTL in this testbench, and the final memory matches the reference model; compile 349 s at 8.2 GB, run 3,648 s at 2.2 GB from the zero start (about 2 cycles a second) | `make gate-saxpy` |
| cell rewrites for gate-level simulation | 169 combinational cells proved equal to Yosys's reading of the Liberty functions, and all 185 cells agree between the assignment and UDP forms (combinational cells over every vector with up to two unknown inputs, sequential cells over 4,000 random steps from unknown state) | `make gate-cells` |
| synthesis of the small build's load-store unit and L1 together (`aby_lsu_l1d`), no wire delay | 1,024,520 cells, 84,015 flops, 31 macros, worst setup slack +642.6 ps and hold +68.4 ps; worst path from the load-store unit to the L1 +916.9 ps, from the L1 to the load-store unit +1,012.8 ps, and from the load-store unit through the L1's accept and back +1,064.7 ps | `make synth SYN_SMALL=aby_lsu_l1d SYN_LARGE=` |
| layout of the large build unit by unit, at reduced parameters | `aby_sched`, `aby_div`, `aby_simt`, `aby_alu` and `aby_ctrl` routed with no DRC violations and positive setup and hold slack (see Layout of the units) | `make pnr PNR_BUILD=<configuration> PNR_TOP=<unit>`, then `make pnr-table` |
| `.ci/run` on a clean clone, 8 cores | passed in 1,668 s with a gate-level simulation beside it: lint and elaboration 120 s, `make test` 968 s with `make formal` beside it (both done at 1,088 s), then `make mutants` (29 of 30 killed, M18 waived). An earlier run on this tree before mutant M23's line was corrected in the table (the load-store return fix had moved it by two lines) took 2,221 s beside a layout and failed only on M23. Not timed on a 2-core machine, which takes two to three times as long | `.ci/run` |

The table below gives the whole small build's worst path across each unit
boundary, from the OpenSTA run in the table above (commit ced70fa). Each is
the worst path from a flop of the first unit to a flop of the last, through
the outputs of the unit between where there is one. Nothing is buffered or
repaired, so a wide net keeps ABC's buffer chains, and there is no wire
delay. The load-store unit and L1 figures are close to those of the
ports-only run of `aby_lsu_l1d` (+470.5, +918.8 and +800.1 ps).

| boundary | units | slack (ps) | cells on the path |
|---|---|---:|---:|
| line request to the L1 | `u_lsu` to `u_l1d` | +471.3 | 42 |
| line return from the L1 | `u_l1d` to `u_lsu` | +920.6 | 39 |
| line request through the L1's accept and back | `u_lsu` to `u_l1d` to `u_lsu` | +805.9 | 41 |
| dispatch to the integer lanes | `u_mrf` to `u_alu` | -146.8 | 41 |
| dispatch to the FP lanes | `u_mrf` to `u_fpu` | -941.6 | 55 |
| dispatch to the divider | `u_mrf` to `u_div` | +1,031.5 | 33 |
| dispatch to the load-store unit | `u_mrf` to `u_lsu` | +632.9 | 39 |
| write-back to the RFC from the integer lanes | `u_alu` to `u_rfc` | -365.8 | 63 |
| write-back to the RFC from the FP lanes | `u_fpu` to `u_rfc` | -371.9 | 63 |
| write-back to the RFC from the divider | `u_div` to `u_rfc` | -372.9 | 63 |
| write-back to the RFC from the load-store unit | `u_lsu` to `u_rfc` | -894.6 | 75 |
| RFC write queue to the MRF | `u_rfc` to `u_mrf` | -1,782.5 | 92 |
| MRF to the RFC | `u_mrf` to `u_rfc` | -553.6 | 45 |
| scheduler to the RFC | `u_sched` to `u_rfc` | -275.3 | 61 |
| fetch to the scheduler | `u_fetch` to `u_sched` | +796.0 | 38 |
| SIMT stack to the scheduler | `u_simt` to `u_sched` | +1,463.6 | 21 |
| load-store unit to the scheduler | `u_lsu` to `u_sched` | -1,186.0 | 90 |
| control to the scheduler | `u_ctrl` to `u_sched` | -849.5 | 85 |

The targets were measured by `make measure` on the measurement cases of
`dv/tests/cases/measure`, each run against a fixed 200-cycle L2 with no
backpressure, with the counters read back over AXI4-Lite. Target 1 compares
the default run with the same run under RFC bypass, target 2 compares the
default active limit (8, small build 4) with all warps active (48, small
build 16), and target 3 is the FMA-issue counter over the cycle counter. The
figures in parentheses are those of the tree before the memory-bound limit
(design-review rows C1 and C2) and the load-store return fix of row G14,
from the same make target, and the figures outside them were measured with
both. The limit costs
the large build's target 2 and 3 figures: `msgemm` now takes 396,158 cycles
at 8 active against 362,927 with all warps active (9.2% over, where it was
1.4% under), and `mbitonic` 181,474 against 163,401 (11.1% over, 5.9%
before).

| kernel | build | MRF reads fall (35% aimed) | MRF writes fall (45% aimed) | cycles over all-active (5% at most) | FMA issue (85% aimed) |
|---|---|---|---|---|---|
| mbitonic | large | 46.1% (47.5%) | 40.9% (42.1%) | 11.1% (5.9%) |  |
| mhistogram | large | 53.5% (55.5%) | 34.0% (34.5%) | 29.0% (20.6%) |  |
| mreduction | large | 58.7% (58.7%) | 44.2% (44.2%) | 22.6% (22.9%) |  |
| msaxpy | large | 65.6% (66.2%) | 57.3% (57.8%) | 12.8% (8.1%) |  |
| msgemm | large | 35.3% (36.9%) | 21.4% (23.2%) | 9.2% (-1.4%) | 33.1% (40.8%) |
| msgemm4x4 | large |  |  |  | 45.9% (49.4%) |
| mstencil | large | 60.6% (60.8%) | 53.0% (52.7%) | 16.7% (10.5%) |  |
| suite | large | 42.3% (43.7%) | 31.9% (33.1%) | | |
| mbitonic | small | 40.3% (40.1%) | 25.9% (26.5%) | 35.8% (33.9%) |  |
| mhistogram | small | 54.2% (55.2%) | 34.6% (34.6%) | 13.6% (15.1%) |  |
| mreduction | small | 56.5% (56.3%) | 40.2% (40.3%) | 38.5% (40.1%) |  |
| msaxpy | small | 59.4% (57.8%) | 56.2% (55.6%) | 22.4% (30.6%) |  |
| msgemm_small | small | 26.9% (26.8%) | 11.8% (11.1%) | 10.2% (7.5%) | 12.1% (12.5%) |
| msgemm4x4_small | small |  |  |  | 16.8% (17.1%) |
| mstencil | small | 53.6% (53.0%) | 48.8% (49.5%) | 25.4% (25.0%) |  |
| suite | small | 34.4% (34.1%) | 22.1% (21.7%) | | |

`msgemm` and `msgemm_small` fill every warp slot (48 and 16) at about 21
registers a thread, so they use a 2 x 4 register tile and serve targets 1
and 2. `msgemm4x4` and `msgemm4x4_small` use the 4 x 4 tile with 32
registers a warp (32 and 8 resident warps), double-buffered shared-memory
tiles and early next-tile loads. They run at the default active limit only
and carry target 3, and they are left out of the suite totals.

### Where the cycles and MRF accesses go

`make measure` also prints five tables from testbench probes that watch the
scheduler's, the register path's and the MRF's interfaces. The MRF traffic
table and the held-load table are from the same run as the targets. The
FP-slot, issue-slot, control-latency and collector tables are from the run of
the tree before the held global-load path and were not updated. The probes keep their own copy of each
warp's scoreboard, control and address-check waits from those interfaces, so
a wait they do not model (a CSR access, a FENCE, a demotion's drain) is
counted as "other" or "not picked".

FP issue slot, share of cycles (default active pool). "Operands" is an FP
instruction ready at the scheduler whose operands are not yet collected. The
last two columns split "no FP instruction ready" for the two largest causes,
an FP instruction behind a control wait and a ready one not picked.

| kernel | build | FP issue | no FP instruction ready | operands | FP lanes busy | load-store back-pressure | fetch | of no FP ready: control wait | of no FP ready: not picked |
|---|---|---|---|---|---|---|---|---|---|
| `msgemm` | large | 41.0% | 32.9% | 20.3% | 0.0% | 5.0% | 0.9% | 8.6% | 20.3% |
| `msgemm4x4` | large | 50.1% | 19.1% | 26.2% | 0.0% | 4.1% | 0.5% | 4.5% | 13.6% |
| `mstencil` | large | 8.1% | 78.3% | 0.0% | 0.0% | 0.1% | 13.5% | 21.3% | 9.8% |
| `msgemm4x4_small` | small | 17.3% | 42.2% | 39.2% | 0.5% | 0.5% | 0.2% | 9.7% | 14.5% |
| `msgemm_small` | small | 12.5% | 64.7% | 21.8% | 0.1% | 0.3% | 0.5% | 18.2% | 14.3% |
| `mstencil` | small | 3.5% | 83.4% | 9.1% | 0.0% | 0.9% | 3.1% | 10.1% | 3.1% |

Issue slot 0 (integer, divide and load-store class), share of slot cycles,
at the default active pool and with every warp active (large build).

| kernel | active | used | control wait | check wait | empty buffer | short wait | unit busy | other |
|---|---|---|---|---|---|---|---|---|
| `mbitonic` | 8 | 72.1% | 1.2% | 0.0% | 2.0% | 1.0% | 11.1% | 12.5% |
| `mbitonic` | 48 | 75.8% | 1.4% | 0.0% | 2.1% | 0.1% | 18.3% | 2.1% |
| `mhistogram` | 8 | 63.8% | 0.4% | 0.0% | 1.2% | 1.2% | 17.9% | 15.4% |
| `mhistogram` | 48 | 72.1% | 0.3% | 0.0% | 1.2% | 0.2% | 19.1% | 6.9% |
| `mreduction` | 8 | 74.1% | 1.3% | 0.0% | 0.2% | 6.0% | 4.9% | 13.5% |
| `mreduction` | 48 | 91.2% | 0.1% | 0.0% | 0.2% | 0.1% | 7.8% | 0.5% |
| `msaxpy` | 8 | 80.3% | 0.1% | 0.0% | 0.3% | 1.6% | 10.8% | 7.0% |
| `msaxpy` | 48 | 89.5% | 0.0% | 0.0% | 0.3% | 0.1% | 9.4% | 0.7% |
| `msgemm` | 8 | 44.6% | 0.5% | 8.0% | 0.3% | 1.0% | 13.2% | 32.4% |
| `msgemm` | 48 | 44.5% | 0.3% | 12.6% | 0.4% | 0.9% | 23.0% | 18.2% |
| `msgemm4x4` | 8 | 35.5% | 0.8% | 17.8% | 1.5% | 1.5% | 6.3% | 36.5% |
| `mstencil` | 8 | 83.5% | 0.1% | 0.0% | 0.4% | 0.5% | 7.0% | 8.5% |
| `mstencil` | 48 | 92.5% | 0.1% | 0.0% | 0.4% | 0.0% | 6.2% | 0.8% |

Long-latency, barrier and promotion waits stay under 0.2% of slot cycles in
every large-build row. In the small build at 4 active, short waits take 11.1%
(`mbitonic`) to 30.5% (`msaxpy`) of the slot cycles of the five kernels other
than SGEMM, against 0.5% to 10.0% at 16 active.

MRF traffic by cause in the large build, default mode (warp-register writes
by why they reach the MRF; reads by the cause of the thread's last MRF
write). Under bypass every write other than load data and launch is a result
of a warp without the RFC, and every read is a register never cached.
Global-load data that reaches W and is then written to the MRF (its warp has
no slot or is being flushed) keeps the cause "load", so the load column holds
every global-load write that reached the MRF. The
small build's figures are printed too, but they count beats and are not
compared with the counters, because a small-build register access takes one
beat or two.

| kernel | writes | load | launch | evict | flush | FMA accumulator | uncached | reads | never cached | evicted | flushed |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `mbitonic` | 24,190 | 3,146 | 1,088 | 2,149 | 17,764 | 0 | 43 | 52,251 | 10,656 | 7,390 | 34,205 |
| `mhistogram` | 4,323 | 704 | 256 | 55 | 3,272 | 0 | 36 | 4,143 | 1,085 | 33 | 3,025 |
| `mreduction` | 16,581 | 1,174 | 1,024 | 958 | 13,232 | 0 | 193 | 25,891 | 2,879 | 116 | 22,896 |
| `msaxpy` | 16,291 | 8,344 | 2,032 | 0 | 5,210 | 0 | 705 | 17,880 | 11,630 | 0 | 6,250 |
| `msgemm` | 198,780 | 3,946 | 128 | 1,012 | 62,599 | 131,041 | 54 | 342,009 | 135,387 | 5,788 | 200,834 |
| `msgemm4x4` | 194,055 | 3,635 | 64 | 2,328 | 56,949 | 131,029 | 50 | 354,131 | 134,863 | 8,711 | 210,557 |
| `mstencil` | 21,549 | 6,969 | 1,024 | 4,463 | 8,827 | 0 | 266 | 23,743 | 8,601 | 4,961 | 10,181 |

No partial-mask or R-stage spill writes were seen in these kernels, and no
read found a partial entry. Reads are split by thread, so a warp read whose
threads differ counts in parts.

Against the tree before the held global-load path, load writes fell from
10,368 to 3,146 in `mbitonic`, from 14,224 to 8,344 in `msaxpy` and from
12,932 to 6,969 in `mstencil`. Part of the saving comes back as evictions
and flushes, because a loaded value now takes an RFC entry: in `mbitonic`
evictions rose from 0 to 2,149 and flush writes from 15,434 to 17,764, and
in `mstencil` evictions rose from 2,474 to 4,463. A load captured while its
warp has no slot, or whose warp is flushed before the data arrives, still
writes the MRF.

Global loads by how they returned, default active pool (probe line `held
loads`). A load qualifies when its active threads sit on one line, and it is
captured when the held result register is free as its line returns.

| kernel | build | global loads | on one line | returned through write-back |
|---|---|---|---|---|
| `mbitonic` | large | 10,368 | 10,368 | 8,357 (80.6%) |
| `mhistogram` | large | 1,076 | 1,076 | 932 (86.6%) |
| `mreduction` | large | 2,176 | 2,176 | 2,001 (92.0%) |
| `msaxpy` | large | 14,224 | 14,224 | 10,177 (71.5%) |
| `msgemm` | large | 5,376 | 5,376 | 4,846 (90.1%) |
| `msgemm4x4` | large | 4,864 | 4,864 | 4,184 (86.0%) |
| `mstencil` | large | 11,168 | 9,404 | 7,102 (63.6%) |
| `mbitonic` | small | 10,368 | 10,368 | 9,600 (92.6%) |
| `mhistogram` | small | 1,076 | 1,076 | 993 (92.3%) |
| `mreduction` | small | 2,176 | 2,176 | 2,090 (96.0%) |
| `msaxpy` | small | 14,224 | 14,224 | 12,694 (89.2%) |
| `msgemm_small` | small | 10,752 | 10,752 | 8,490 (79.0%) |
| `msgemm4x4_small` | small | 6,848 | 6,848 | 5,385 (78.6%) |
| `mstencil` | small | 11,168 | 9,404 | 8,625 (77.2%) |

Control latency, cycles from a control instruction's issue to its warp's next
issue (BAR and EXIT left out), default active pool.

| kernel | build | count | mean | 8 or less | 12 or less | over 64 |
|---|---|---|---|---|---|---|
| `mbitonic` | large | 52,696 | 35.7 | 11.4% | 67.8% | 5.0% |
| `mhistogram` | large | 3,136 | 13.4 | 18.6% | 85.2% | 0.7% |
| `mreduction` | large | 36,736 | 10.8 | 18.7% | 79.7% | 0.0% |
| `msaxpy` | large | 8,129 | 18.9 | 24.0% | 90.4% | 1.6% |
| `msgemm` | large | 2,048 | 18.8 | 3.1% | 84.8% | 1.5% |
| `msgemm4x4` | large | 1,024 | 14.3 | 9.0% | 89.5% | 1.5% |
| `mstencil` | large | 4,332 | 66.0 | 24.7% | 86.1% | 7.3% |
| `mbitonic` | small | 52,696 | 42.0 | 0.0% | 45.3% | 11.2% |
| `mreduction` | small | 36,736 | 12.8 | 0.0% | 67.6% | 0.6% |

No control latency below 8 cycles was seen. The static guess saves the
buffer refill, but from issue to resolution a control instruction still
passes R1, R2, collection or direct dispatch and the first integer stage,
and the warp's next instruction then needs its own pick. The same probe was
not run on the tree before the static guess, so there is no before figure.

Collectors, default active pool. A collector's held cycles are split by
phase in the printed table; the columns here give the cycles spent reading
its sources, the cycles lost to bank reads that lost arbitration (reads and
write-queue writes together) and the cycles its full operand set waited for
the execution unit, and the last column counts the cycles an issue lane's
R2 offered an instruction that found no free collector.

| kernel | build | allocations a cycle | held cycles an allocation | of which reading | lost bank reads | waiting for the unit | R2 offers refused (lane cycles) |
|---|---|---|---|---|---|---|---|
| `mbitonic` | large | 0.31 | 3.02 | 0.92 | 0.01 | 0.47 | 7,463 |
| `mhistogram` | large | 0.24 | 3.43 | 0.82 | 0.00 | 1.13 | 938 |
| `mreduction` | large | 0.26 | 2.00 | 0.87 | 0.00 | 0.00 | 0 |
| `msaxpy` | large | 0.28 | 2.30 | 0.90 | 0.00 | 0.27 | 878 |
| `msgemm` | large | 0.81 | 3.01 | 1.12 | 0.11 | 0.57 | 139,521 |
| `msgemm4x4` | large | 0.82 | 3.18 | 1.38 | 0.30 | 0.28 | 110,942 |
| `mstencil` | large | 0.46 | 2.03 | 0.84 | 0.01 | 0.03 | 535 |
| `mbitonic` | small | 0.18 | 5.04 | 1.68 | 0.20 | 0.22 | 4,171 |
| `mhistogram` | small | 0.15 | 5.23 | 1.43 | 0.12 | 0.42 | 313 |
| `mreduction` | small | 0.14 | 4.62 | 1.55 | 0.14 | 0.11 | 225 |
| `msaxpy` | small | 0.16 | 5.89 | 2.05 | 0.14 | 0.63 | 1,713 |
| `msgemm4x4_small` | small | 0.31 | 10.15 | 3.32 | 3.36 | 0.31 | 355,448 |
| `msgemm_small` | small | 0.32 | 8.25 | 2.68 | 2.42 | 0.37 | 297,938 |
| `mstencil` | small | 0.24 | 5.61 | 1.75 | 0.54 | 0.22 | 5,059 |

### Layout of the units

The large build is laid out unit by unit, each unit on its own with its
interface ports flattened as in `make synth`. None of them fits a run here
at full size. After synthesis they range from 51,092 cells (`aby_div`) to
1,230,899 (`aby_rfc`), while a 10,425-cell unit took just over an hour and
4.6 GB to route. Each unit is therefore built from the same RTL with smaller
parameters. `rtl/cfg/layout` has 4 threads on 2 lanes, 4 warps, 2 RFC slots,
2 MRF banks of 32 rows, one issue slot, 2 CTAs, one SFU lane and 2 divider
lanes, a 2 KB L1 with 4 MSHRs and 2 fill buffers, and 1 KB of shared memory.
`rtl/cfg/narrow` is the same on one lane and 2 warps, with one divider lane
and one MRF lane a bank. We use it for units whose detailed routing at 2
lanes would outgrow the 10 GB a run may take here. `aby_simt` at 2 lanes
reached 6.2 GB halfway through its first pass, and `aby_ctrl` at 29,456
cells passed 8 GB in its first pass.

The cell counts below are after the flow's synthesis step
(`make pnr` runs it first, and `SYN_TIMING=0 syn/synth.sh build/synth
<configuration> <unit>` runs it alone).

| unit | large build (cells) | `layout` (cells) | `narrow` (cells) |
|---|---|---|---|
| `aby_sched` | 173,134 | 10,425 | |
| `aby_div` | 51,092 | 11,303 | |
| `aby_simt` | 133,288 | 21,000 | 11,886 |
| `aby_alu` | 320,396 | 22,276 | 11,965 |
| `aby_ctrl` | 66,335 | 29,456 | 29,205 |
| `aby_fetch` | 172,113 | 42,303 | 36,503 |
| `aby_rfc` | 1,230,899 | 44,571 | 42,372 |
| `aby_fpu` | 752,085 | 54,701 | 39,571 |
| `aby_mrf` | 851,296 | 99,818 | |
| `aby_lsu` | 598,199 | 129,758 | 131,709 |
| `aby_l1d` | 685,793 | 276,064 | |

Some units shrink far less than the lanes and warps. The instruction cache
has a fixed 16 KB (16 macros in every configuration), and every line path of
the load-store unit and the L1 is 128 bytes wide whatever the lane count.
The load-store unit's return path alone is 44,772 cells in `layout`, and the
L1's atomic unit 82,221. `aby_mrf` does not synthesize in `narrow`, because
the slang frontend stops on a construct it does not implement at one MRF
lane a bank. `aby_l1d` was not synthesized in `narrow`.

Each routed unit is given below. Setup is timed at WC and hold at BC, and the
run time covers synthesis through the finish stage with 3 threads (2 for
`aby_div`).

| unit | configuration | area (um2) | standard cells | utilization | macros | setup WNS / TNS (ps) | hold WNS (ps) | DRC violations | power WC / BC (mW) | run time (s) | peak memory (GB) | make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `aby_sched` | `layout` (10,425 cells) | 1,491.9 | 12,761 | 34.0% | 0 | +178.5 / 0 | +40.2 | 0 | 1.27 / 2.02 | 3,866 | 4.6 | `make pnr PNR_BUILD=layout PNR_TOP=aby_sched`, then `make pnr-table` with the same settings |
| `aby_simt` | `narrow` (11,886 cells) | 1,636.8 | 12,959 | 31.9% | 0 | +524.3 / 0 | +45.2 | 0 | 1.94 / 3.07 | 2,808 | 4.7 | `make pnr PNR_BUILD=narrow PNR_TOP=aby_simt`, then `make pnr-table` with the same settings |
| `aby_div` | `layout` (11,303 cells) | 1,456.9 | 13,201 | 33.2% | 0 | +598.9 / 0 | +46.2 | 0 | 2.87 / 4.60 | 2,940 | 5.5 | `make pnr PNR_BUILD=layout PNR_TOP=aby_div`, then `make pnr-table` with the same settings |
| `aby_alu` | `narrow` (11,965 cells) | 1,547.8 | 13,435 | 32.1% | 0 | +682.4 / 0 | +31.2 | 0 | 3.13 / 5.16 | 1,638 (609 to global routing in a first run that was stopped at the start of detailed routing, then 1,029 for detailed routing and the finish stage on its result) | 4.6 | `make pnr PNR_BUILD=narrow PNR_TOP=aby_alu`, then `PNR_STAGES="route finish" make pnr PNR_BUILD=narrow PNR_TOP=aby_alu` and `make pnr-table` with the same settings |
| `aby_ctrl` | `narrow` (29,205 cells) | 4,229.5 | 33,439 | 32.7% | 0 | +652.0 / 0 | +46.4 | 0 | 3.89 / 6.15 | 3,103 | 10.5 | `PNR_MEMORY_GB=12 PNR_TIME_LIMIT=9000 make pnr PNR_BUILD=narrow PNR_TOP=aby_ctrl`, then `make pnr-table` with the same settings |

## Known issues

Each line is a missed target, a feature not yet built or a weakness found by
a test, a probe or by reading, with its reason. Failing top-level tests are
listed in `dv/tests/known_failures.txt`, which lists no test now.

- Target 1 is met for reads in the large build's suite (42.3%) and missed
  for writes (31.9% against 45%), and missed on both in the small build
  (34.4% and 22.1%), by `make measure` on the sums of the six suite kernels.
  Before the memory-bound limit the figures were 43.7% and 33.1% (large)
  and 34.1% and 21.7% (small), and before the held global-load path 40.9%
  and 29.8% (large) and 31.4% and 19.0% (small). In the large build `msaxpy`
  (57.3%) and `mstencil` (53.0%) meet the write figure and `mreduction`
  (44.2%) is just under it. SGEMM decides the sums, because its 258,944
  bypassed writes are most of the large suite's 421,224. `msgemm` falls only
  21.4% (23.2% before the limit), because most of its writes (131,041 of
  198,780 before the limit) are FMA accumulators, which rule 1 of the
  register path writes around the RFC, and 62,599 are demotion flushes. The
  held path already returns 90.1% of `msgemm`'s global loads through
  write-back and its load writes are down to 3,946, so what is left is
  flushes and accumulators. The other refinement the architecture names, a
  read miss filling the RFC from the collector, has not been built.
- Target 2 is missed in the large build by all six kernels: `mbitonic`
  (11.1%, 181,474 cycles against 163,401), `mhistogram` (29.0%),
  `mreduction` (22.6%), `msaxpy` (12.8%), `mstencil` (16.7%) and `msgemm`
  (9.2%). Before the memory-bound limit they were 5.9%, 20.6%, 22.9%, 8.1%,
  10.5% and -1.4%, so the limit costs the default runs of the large build up
  to 11 points. All six small-build kernels miss it (10.2% to 38.5%, 7.5% to
  40.1% before the limit). The held global-load path
  moved `mhistogram` from 13.0% to 20.6% and `msaxpy` from 11.4% to 8.1% and
  left the others within a point. `mhistogram`'s default run went from
  19,805 to 21,130 cycles while its all-active run stayed at 17,526 (`make
  measure BUILDS=large MEASURE_CASES=mhistogram`, before and after). Each
  CTA ends by adding its counts to 64 global bins on two lines, so the run's
  64 AMOADD warp instructions fall 32 on each line, and the L1 takes one
  exclusive round trip of about 417 cycles for each. The run lasts as long
  as those two chains and the gaps in them, which open while the next CTA
  has not yet reached its merge. While an atomic waits at the head of the
  in-order global queue for its line, the load-store unit refuses every
  dispatch once that queue is full (design-review row Q4). The issue-slot
  probe's load-store share of slot 0 at 8 active rose from 2,657 to 4,058
  cycles, which is the whole slowdown. A copy of this tree that marks no load
  single gives exactly the cycles of the tree before, at fixed L2 latencies
  of 190 to 210 cycles, so the held capture changes the warps' timing
  against the atomic chains. A copy whose W stage writes held data to the
  MRF instead of allocating an RFC entry lay between the two: at L2
  latencies of 195, 198, 200 and 202 cycles its default runs averaged 20,256
  cycles, against 21,157 on this tree and 20,004 before, and at 200 cycles
  alone it was as slow as this tree (21,077). So the RFC allocation of held
  data accounts for part of the loss, and the rest comes with the capture
  itself, whose completions skip the response stage and the MRF port. The held path's own resources hold nothing
  back. Counts added to a copy for this found no cycle of the default run in
  which W refused a held result, and the return tags were never within two
  of full. Every refused dispatch came with the global queue within two of
  full, and in 7,200 of the 7,581 cycles in which the L1 refused the unit's
  line request (5,817 before) an atomic was at the head.
  No change was made, because what would help is letting other warps'
  requests pass an atomic that the L1 refuses, which changes the global
  queue's order and needs its own review. The figure is also sensitive to
  the L2 latency: run by hand on the same simulator with `+l2_fixed` from
  190 to 210 cycles, the default run lay 13.5% to 27.2% over all-active
  (mean 20.3%) against 12.4% to 15.7% (mean 13.9%) before the held path.
  Two attempts were made on this tree before the held path: lazy
  barrier demotion with the static guess and same-cycle pickers, then issue
  behind a warp's own unchecked memory instruction, which took `mhistogram`
  from 18.6% to 13.0% and `mstencil` from 12.6% to 10.7%. On the tree before
  the held path the issue-slot probe put the remaining slot 0 losses at 8
  active on busy units (5% to 18%) and on "other", waits the probe does not
  model (7% to 15%, a CSR access, a FENCE or a demotion's drain), and in
  `mreduction` on short waits (6.0%). Which of those the all-active runs hide
  better has not been measured.
- Target 3 is missed: `msgemm4x4` issues an FMA in 45.9% of cycles in the
  large build and 16.8% in the small build, and `msgemm` in 33.1% and 12.1%
  (49.4%, 17.1%, 40.8% and 12.5% before the memory-bound limit, and 49.7%,
  17.2%, 40.7% and 12.4% before the held global-load path).
  Two attempts were made on this tree: the load-store pipeline (24.0% to
  43.5%) and collectors that dispatch in the cycle their last reads return
  (43.5% to 49.7%). On the tree before the held global-load path the FP-slot
  probe put the largest loss on operands not
  collected (26.2% of cycles in `msgemm4x4`) and FP instructions ready but
  not picked (13.6%). Each collector is held 3.18 cycles an allocation, so
  the four collectors give at most about 1.26 allocations a cycle against
  the 1.6 to 1.7 that design-review row D1 estimates for SGEMM, and issue
  lanes found no free collector in 110,942 lane cycles. More collectors or a
  shorter hold is the next step. In the small build each source is read as
  two rows of one bank, so a collector is held about ten cycles, and a warp
  FMA holds the FP lanes for two cycles, so the figure cannot exceed 50%
  there.
- The held result register of the load-store unit adds a register of 32
  threads of data (1,024 flops in both builds) and one bit per return tag,
  and the RFC's flush acceptance now reads the pending bits of the requested
  slot and the load-store write-back port. `aby_rfc` then gave -731.8 ps
  against -724.3 ps before (`make synth SYN_SMALL= SYN_LARGE=aby_rfc`,
  1,230,540 cells), with the same worst paths, from R2's hit entries to the
  valid, cause, beat, register, mask and sequence outputs of the two
  write-queue ports, now 63 cells deep. `aby_lsu` itself meets the clock
  with the held path (design-review row G6, see Measured results). The
  capture decision and the write-back source read only flops, and no path
  runs from `wb_lsu.ready` to `mrfwr_lsu`.
- One part of the held path has no test: a bound on how long a tagged
  completion waits behind held results (design-review row G7). The
  register-path testbench's load-store model picks among due completions at
  random, so a bound there would measure the model, and the load-store unit's
  own testbench does not check one. The other two parts now have checks in
  `make unit TEST=regpath`: a held result that reaches W while another slot's
  flush holds its warp's flush request back (case
  `directed_held_flush_overlap`, row G4), and the count and longest run of
  cycles in which W refuses `wb_lsu`, reported per phase and failing past 64
  cycles (row G10). The longest run seen is 13 cycles in the small build and 4 in the large build.
- `aby_rfc` missed 2,500 ps by 724.3 ps before the held global-load path
  and by 731.8 ps after it (`make synth SYN_SMALL= SYN_LARGE=aby_rfc`, large
  build, 1,230,899 and 1,230,540 cells, 66,177 flops) with its
  read split into R1 and R2 and its write-queue pushes given a registered
  push stage, which sends each push's data a cycle after its grant. The
  worst paths of the tree before, from a write-back port's warp through the
  W stage's match, victim choice and grant into the data of write-queue
  port 0 (87 cells, -1,959.2 ps), are gone. The ten worst paths now start at
  one of R2's registered hit entries (`u_rstage/r2_hit_entry`) and end at
  the valid, beat, register, mask and sequence outputs of the two write-queue
  ports (`mrfwr0`, `mrfwr1`), 62 cells deep. In the RTL the hit entries reach
  those outputs through R2's pins, which remove entries from the victim
  ranks, and then through the W stage's victim choice and the write-queue
  grant, so the next step is to rank the victims from a registered
  exclusion mask, computed a cycle ahead from R1's move and R2's grants and
  action. The report does not list the cells of the path, so this reading
  is not yet confirmed. The push stage and the victim ranks cost cells: the
  RFC stores 49,152 data bits (8 slots of 6 entries of 32 threads) at 25.0
  cells a stored bit, against 18.8 before. It has 5 source read ports
  (issue lane 0 has no third-source port in the large build), 2 write-queue
  read ports, and 8 writers per entry (4 write-back hits and 4 late
  allocation writes). This tree has made two attempts on the RFC's timing,
  the two-stage read and then the push stage, after the two of the tree
  before (-2,168.2 ps).
- `make synth` maps with `syn/abc_fast.script` (one `&nf` pass, no choice
  computation) in place of the flow's area script, because the choice step did
  not finish on the register-path and L1 units in an hour. The slacks are
  somewhat pessimistic for it (about 9% more delay on an integer lane) and
  optimistic for the lack of placement, wire delay and clock skew.
- The whole small build misses 2,500 ps by 1,782.5 ps in OpenSTA alone
  (`make synth SYN_SMALL=aby_sm SYN_LARGE= SYN_REUSE=1 STA_ENGINE=opensta
  STA_MEMORY_GB=12`, commit ced70fa), and 11 of its 18 unit crossings have
  negative slack (see the crossing table). The worst paths start at the RFC's
  R-stage operand register (`u_rfc/u_rstage/operand.inst`) and end at the
  enables of the MRF's write-queue entries (`u_mrf/u_wq/entry_enable_q`), 92
  cells deep. The path report puts 64 of them in the RFC (its tag lookup, its
  W stage and the write-queue port that `aby_rfc` misses by 731.8 ps on its
  own) and 28 in the MRF write queue's entry allocation, in the same cycle.
  The unit runs see only the 500 ps output delay at that port. Write-back into
  the RFC's slot data (-365.8 to -894.6 ps), dispatch to the FP lanes
  (-941.6 ps) and the load-store unit's and the control unit's paths into
  the scheduler's in-flight count (-1,186.0 and -849.5 ps) also miss. This
  run buffers and repairs nothing and has no wire delay, and it has not been
  compared with the stock step on the whole SM, because OpenROAD does not
  fit here: the stock step ran for over an hour past 10.7 GB on the tree
  before the held global-load path, and the ports-only step (`STA_REPAIR=0`)
  was ended by the out-of-memory killer at 14.2 GB in its first timing
  update. OpenSTA alone peaked at 10.4 GB. On `aby_lsu_l1d` the ports-only
  step gave crossing slacks within 6 ps of the whole-SM figures here.
- `make gate-saxpy` runs in Icarus, because the Verilator build does not fit
  this machine. With blocks, Verilator's first pass held 5.9 GB for the
  million cells of `aby_lsu_l1d`, and each block's own Verilator process held
  about 4 GB whatever the block's size, because every process reads the
  whole netlist, so the whole SM (2.8 million cells) would need about 16 GB
  for the first pass. Writing each module to its own file does not help (see
  Build and test). The Icarus route compiles at 8.2 GB and runs at 2.2 GB.
  On the netlist of commit ced70fa the Icarus run from a zero start runs
  at about 2 cycles a second, so saxpy takes about an hour. It passed in
  3,648 s, ending in 7,115 cycles as the RTL does in the same testbench. The
  same netlist started from unknown state ran 11,000 cycles at about 17 a
  second without finishing the kernel and was stopped by hand. We take that
  to be unknowns that the gates cannot resolve, but it was not traced to a
  flop. `make gate-reset` still starts from unknown state.
- The ports-only timing step (`STA_REPAIR=0`) keeps ABC's buffers and
  buffers only the ports, so it lacks the repair step's buffering and sizing
  of wide nets, besides placement and wire delay, and it is pessimistic for
  it. On the netlist of `aby_lsu_l1d` it took 334 s at 6.4 GB and gave a
  worst setup slack of +329.9 ps against the stock step's +642.6 ps, and
  crossing slacks of +470.5 ps (load-store unit to L1), +918.8 ps (L1 to
  load-store unit) and +800.1 ps (through the L1's accept and back) against
  +916.9, +1,012.8 and +1,064.7 ps. It was run by hand as `syn/synth.sh`
  runs it.
- `make pnr` has routed 5 of the large build's 11 units, all at reduced
  parameters and none at full size: `aby_sched` and `aby_div` in
  `rtl/cfg/layout` and `aby_simt`, `aby_alu` and `aby_ctrl` in
  `rtl/cfg/narrow` (see Layout of the units). The other attempts did not
  route.
  - `aby_simt` in `rtl/cfg/layout` (21,000 cells) was stopped by hand in its
    first detailed routing pass after 1,832 s. It had reached 6.2 GB and was
    still growing, and the machine was down to 2 GB free with a second run
    beside it. After global routing it had 22,683 standard cells at 31.8%
    utilization, with a worst setup slack of +275.7 ps and hold of +52.4 ps
    in the flow's metrics. Its second attempt in `rtl/cfg/narrow` routed.
  - `aby_alu` in `rtl/cfg/narrow` (11,965 cells) was first stopped by hand
    at the start of detailed routing after 655 s, to leave one run on a
    machine with less than 10 GB free, and its detailed routing and finish
    stages were then run on that run's global routing (`PNR_STAGES`). It was
    not run at 2 lanes (22,276 cells), because `aby_simt` at that size had
    grown past 6 GB in its first routing pass.
  - `aby_ctrl` in `rtl/cfg/layout` (29,456 cells) was stopped by its 8 GB
    memory limit 40% of the way through its first detailed routing pass,
    after 1,628 s at 8.1 GB. After global routing it had 33,768 standard
    cells at 32.7% utilization, a worst setup slack of +636.8 ps and hold of
    +46.1 ps. Its second attempt in `rtl/cfg/narrow` (29,205 cells) routed
    with a 12 GB limit and peaked at 10.5 GB in the first two passes.
  - `aby_fetch` in `rtl/cfg/narrow` (36,503 cells) failed in clock tree
    synthesis after 786 s at 1.0 GB. The hold repair after the clock tree
    found 1,997 endpoints at up to -366 ps, inserted 7,736 buffers and
    stopped at the repairer's buffer limit ("RSZ-0060 Max buffer count
    reached") with -93.8 ps left. The endpoints are the instruction cache's
    line buffer and the fetch PCs, which are loaded straight from ports (see
    the next item). After placement it had 38,015 standard cells at 30.1%
    utilization with its 16 macros, and a worst setup slack of +41.6 ps and
    hold of +46.1 ps with ideal clocks. A smaller configuration would not
    help, because the line buffer is as wide in every configuration.
  - `aby_mrf` in `rtl/cfg/layout` (99,818 cells) was run through global
    routing only (`PNR_STAGES="floorplan place cts grt"`), because its
    detailed routing would need far more than 10 GB. `aby_ctrl` peaked at
    10.5 GB with 33,439 cells after global routing, about 0.31 GB for every
    1,000 cells, which puts this unit near 31 GB. It failed in clock tree
    synthesis the same way as `aby_fetch`. The hold repair found 4,477 endpoints at up to
    -369 ps (the operand holders, the write queue and the debug request),
    inserted 20,146 buffers (12.8% more area) and stopped at the buffer
    limit with -118.5 ps left. Before that, the setup repair had left one of
    793 output endpoints at -1.0 ps from -252.1 ps. After placement it had
    99,602 standard cells at 29.8% utilization, with a worst setup slack of
    +66.3 ps and hold of +51.3 ps with ideal clocks. It took 2,646 s at a
    peak of 2.0 GB (1,155 s to placement in a first run, which was stopped
    in its clock tree step to leave memory for a routing run, then 1,491 s
    for the clock tree step on its result with `PNR_STAGES="cts grt"`).
  - `aby_fpu` in `rtl/cfg/narrow` (39,571 cells) was stopped by its 10 GB
    memory limit 70% of the way through its first detailed routing pass,
    after 2,267 s. It ran with 2 router threads (`NUM_CORES=2`) to see
    whether fewer threads lower the peak. Per 1,000 cells it held 0.23 GB
    at 70% of the first pass against 0.26 GB for `aby_ctrl` with 3 threads,
    which is too small a saving to fit the unit, and the pass ran at about
    half the speed. After global routing it had 42,702 standard cells at
    31.7% utilization, a worst setup slack of +165.2 ps and hold of
    +21.1 ps. `rtl/cfg/narrow` is its smallest configuration. Over half of
    the unit is its single SFU lane (16,124 cells after synthesis) and that
    lane's table of constants (6,271), which no parameter makes smaller.
  - `aby_lsu` in `rtl/cfg/narrow` (131,709 cells) was run through global
    routing only, because its detailed routing would need about 43 GB at
    the rate of `aby_ctrl`. Its clock tree step closed hold on 4,952
    endpoints (up to -510 ps before repair) with 4,821 buffers and left
    setup at +0.5 ps. After it, the unit had 138,334 standard cells at
    32.3% utilization, and the step finished after 2,227 s at a peak of
    2.2 GB. Its global routing then finished in 1,479 s at 3.5 GB (read
    from the flow's own log, because the run's status file lost its last
    line when the run's script was stopped): 138,348 standard cells at 32.3%
    utilization, a worst setup slack of -2.2 ps and hold of +44.0 ps.
  - `aby_rfc` in `rtl/cfg/narrow` (42,372 cells) was still in the setup
    repair of its clock tree step at the time of writing, with 2 router
    threads and a 10 GB limit. After placement it had 47,758 standard
    cells at 31.5% utilization, a worst setup slack of -445.6 ps with ideal clocks and a
    hold slack of +48.2 ps. Its detailed routing is expected to pass 10 GB
    like `aby_fpu`.
  - `aby_l1d` (276,064 cells in `rtl/cfg/layout`) has not been run. Its
    global-routing run was to follow `aby_lsu` on the one slot kept for such
    runs beside the routing runs, and `aby_mrf` and `aby_lsu` took 44 and
    over 50 minutes there, most of it in the hold repair after the clock
    tree. It was not synthesized in `rtl/cfg/narrow` either.
- Unit layouts time their ports against the ideal clock edge
  (`syn/constraints.sdc`: 50 ps minimum input delay, 500 ps maximum output
  delay), while after clock tree synthesis the unit's flops see about
  300 ps of insertion delay (283 to 318 ps in `aby_ctrl`). Every path from a
  port into a flop therefore needs about 300 ps of hold buffers, and every
  path from a flop to a port loses as much setup slack. `aby_ctrl` was
  given 2,814 hold buffers on 1,777 endpoints, about a tenth of its cells,
  and `aby_fetch` and `aby_mrf` run out of the repairer's buffer budget.
  Inside the SM the flops on both sides of a unit's port sit on the same
  clock tree, so these hold violations and lost slack do not arise there.
  The port delays would have to be taken against a virtual clock that
  carries the expected insertion delay.
- The whole small build stopped after synthesis (design-review row D5). The
  reduced whole SM (`rtl/cfg/layout`) is still 690,366 cells, because the L1,
  the instruction cache and the 128-byte line paths do not shrink with lanes
  or warps. Its run stopped in the floorplan's repair step after 2,926 s at
  the earlier 40% utilization, and it has not been run at the current
  floorplan settings. Two earlier runs of `aby_div` at 40% utilization and a
  placement density of 0.60 did not finish (one spent 1,105 s in global
  routing and over an hour in detailed routing), so the flow now places at
  30% and 0.45 and stops detailed routing after 24 passes. The routed
  `aby_div` needed 6, `aby_sched` 5, `aby_simt` 4 and `aby_alu` 4.
- Do not pass `-t` in `YOSYS_FLAGS` to `make synth`: the flow reads module
  lists back from Yosys output, and the timestamps make it fail with "module
  not found".
- Yosys 0.69 crashes in `fsm_extract` on the flat small SM, so the flattened
  synthesis pass runs with `-nofsm`.
- Register coherence is not proved for written values, bounded or unbounded.
  At 4 warps, 2 lanes, 3 RFC entries a slot and a 4-place write queue,
  `regpath:bmc` in `make formal` shows that no path of up to 7 cycles from
  reset breaks `read_returns_latest`, and step 7 had no answer after 3.5
  minutes. The first read of a value written by a unit is not met by step 8
  and is met at step 10 in a narrower environment (`reach_read`), so the bound
  checks only reads of registers not yet written, under every order of writes,
  pushes and stalls of the first 7 cycles. A full write queue is met at step
  3, inside the bound, and a flush walk that writes back all three entries and
  meets a full queue ends at step 8. Planted faults in the write-queue search
  are not caught within the bound. The unbounded task `regpath:prove` was not
  decided at the old sizes and has not been run at the new ones. The property
  is checked in simulation by `aby_mrf_coherence_checker` in every top-level
  test. `dv/formal/README.rst` describes a proof in two parts. Its MRF half
  (`mrfpath:facts` and `mrfpath:prove`) is proved unbounded and runs in
  `make formal`, and the RFC half, which would take the MRF half's guarantee
  as its assumption, is not written.
- The load-store unit reserves a global-queue place and a return tag for every
  instruction it takes, so global atomics that hold the L1 also hold back
  shared accesses of other warps at acceptance (review row Q4). The delay
  this causes has not been measured.
- The L1 takes a long stream of store lines at one line every 5 cycles (four
  W beats and one issuer cycle), so scattered per-thread stores are still
  slow. Random programs keep a 1,000,000-cycle watchdog and `regs_max` a
  400,000-cycle one.
- The L1 streaming figure over a 256-line stream is held near 26.8 bytes a
  cycle by the first 200-cycle round trip; the sustained figure after it is
  31.9 of 32.
- Global atomics of one line take one exclusive round trip each, so a
  histogram whose bins fit in two lines has at most two sequences in flight.
- The divider holds one warp instruction at a time (radix 2, about 142 cycles
  a full warp in the large build).
- Work that waits for the load-store unit (a memory instruction until its
  address check, and the instructions a warp issues behind it) is limited to
  three instructions in flight, and a memory instruction always takes a
  collector, so one collector and the dispatch registers always stay with
  other work (design-review rows C1 and C2). The case `atomic_fp_issue`
  passes on both builds, with a longest FP stall of 28 cycles in the small
  build and 5 in the large build against its bound of 64 (416 and 10 before,
  `make -f dv/top.mk`). Its variants pass on both builds too, with longest
  FP stalls of 16 cycles small and 5 large for one atomic warp
  (`fp_issue_atomic_one`, 244 small before), 22 and 3 for four warps whose
  shared accesses conflict on one bank (`fp_issue_bank_storm`, 180 and 117
  before), 32 and 11 for four warps storing to 32 lines an instruction
  (`fp_issue_scatter`, 1,464 and 1,674 before) and 30 and 4 for
  `fp_issue_atomic_data`. The limit counts an instruction from its pick, so a
  kernel with many memory instructions issues fewer of them at once even
  when the load-store unit takes them at once. By `make measure` it costs
  the large build up to 11 points of target 2 (`msgemm` 9.2% over
  all-active against -1.4% before, `mbitonic` 11.1% against 5.9%) and 3.5
  points of target 3 (`msgemm4x4` 45.9% against 49.4%). The small build's
  figures move by less than a point in target 3 and by at most 3 points in
  target 2, except `msaxpy`, which gains 8. A dispatch register for memory
  instructions alone (design-review row C5), or a release when the
  load-store unit takes the instruction rather than at its address check,
  would shorten what is counted. Neither is built. The probes do not see the
  limit, so a warp it holds shows as ready and not picked. In the large
  build's `msgemm` ready FP work not picked rose from 19.2% to 35.2% of
  cycles while waits for operands fell from 20.4% to 5.2%, because the FMAs
  picked behind an unchecked FLW count against the limit, so the bottleneck
  moved from the collectors to the limit (review row C4).
- Divides can hold the collectors and dispatch registers in the same way,
  since the divider takes one warp instruction at a time (about 142 cycles a
  full warp in the large build). Several warps with divides behind one busy
  divider could stop every warp of the small build for longer than 64
  cycles. No case measures it.
- For a kernel with a faulting memory instruction, counters 2, 3, 6 and 13
  include up to two discarded instructions per fault, a number that depends
  on timing (design-review row E2). The testbench compares the counters
  exactly with its own port counts, but no check of the stated range against
  the reference model is written.
- The counter cross-check at the end of every top-level test compares cycles,
  issue slots, RFC hits and misses, L1 hits and misses, FMA issues,
  shared-memory replays and bank conflicts exactly, MRF reads and writes
  within bounds from the MRF's RAM accesses, and demotions and elided writes
  within bounds. Elided writes have only an upper bound, one for each
  register named by an issued DEAD hint, because an RFC entry that holds some
  threads of a register is elided on its own.
- The counter cross-check holds the SM's MRF write count against the RAM
  writes inside the MRF only as a range, one to 32 RAM writes for each
  counted write, so a write the counter misses is caught only when the other
  writes of a case leave no room. The load-store unit's return stage used to
  skip the empty first beat of a line whose threads all sit in the second
  beat of the small build, so counter 1 missed that write, and
  `load_partial` and `bypass_load_partial` passed with it. Before the fix
  `bypass_load_upper_beat` found 33,024 RAM writes where 32 times the
  counter allowed 29,184, and `load_line_split` (thread 31 alone on a second
  line) 14,756 against 14,720. These two and `bypass_load_high_lanes` leave
  little or no room and pass with the fix (design-review row G14), but other
  producers are covered only by their own checkers.
- In random programs with a fault, a store of the killed CTA still in flight
  at the kill is checked only to leave its own or an older value, and words
  touched by an atomic in flight are left out of the final memory comparison.
  The monitor stops comparing a faulting warp at its faulting instruction.
- The regpath directed cases for review rows V1 (`directed_kill_reuse`) and
  V3 (`directed_pinned_wait`) have been seen to fail only on copies of the
  RTL without their rules. On the small build, with the bound checkers left
  out of the copy, the V1 case reports that the killed warp's DEAD removed
  the new owner's x1 and the V3 case that no port waited for a victim. With
  the checkers in, `aby_rfc_rstage_checker` and `aby_rfc_checker` stop the
  run first. Neither copy is in `make mutants`.
- On the copy without the row D4 rule the older same-cycle victim case fails
  first, so `directed_hit_alloc` has not been seen to fail on its own. The
  directed test for an R lane held while the other lane's DEAD of the same
  warp fires is not written.
- By reading only: a misaligned-JAL fault can now reach SIMT control before
  the JAL's link write-back when write-back stalls for two or more cycles, so
  the discarded link write could differ from the model's. The case
  `misaligned_jal` keeps the write queue busy behind a misaligned JAL and
  passes on both builds, but no probe has confirmed that its link write was
  still waiting when the fault arrived.
- The SIMT control's skip of its empty outcome queue and the L1's new accept
  rules (a queued hit holds back only misses and store hits of its own set,
  merges and misses take the target RAM port first) were not reviewed by
  anyone who had no part in them.
- The `make formal` scheduler harness has one issue slot, so the large build's
  second greedy slot is covered only by the checker's one-hot assertion in
  simulation.
- Verilator 5.052 does not count the line point of a `case` arm that is a
  `return`, so `make coverage` excludes the line points of the shared-atomic
  arms in `aby_lsu_smem.sv` with that reason. Their branch points count and
  are hit.
- M18 of the deliberate test bugs is waived as equivalent.
- Each top-level run has a 900 s wall-clock limit besides its cycle
  watchdog, so a heavily loaded host can fail a long case without a design
  fault.
- `.ci/run` took 1,950 s on a quiet 8-core machine. It has not been run on a
  2-core machine, where at two to three times as long it would take about 65
  to 98 minutes, over 45 minutes but inside the 120-minute limit.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `aby_large.f`, `aby_small.f` and `aby_checkers.f` file lists |
| `rtl/cfg/` | configuration packages of the two builds, of the two reduced layout configurations and of the formal proofs |
| `dv/unit/` | unit testbenches |
| `dv/tb/`, `dv/model/` | top-level testbench with its probes, and the C reference model over DPI |
| `dv/gen/` | random program generator and the DEAD-hint liveness check |
| `dv/tests/cases/` | kernels and test cases written for the project, with the measurement cases in `measure/` and the qemu cross-check programs in `isa/` |
| `dv/formal/` | SymbiYosys harnesses and tasks |
| `dv/coverage/` | coverage report script, cover points and exclusions |
| `dv/gate/` | netlist rewrite for simulation, its cell models and check, gate-level testbenches and the fakeram simulation model |
| `dv/mutants/` | table of deliberate test bugs |
| `dv/model_check/` | Murphi model of the L1 protocol |
| `doc/` | specification (reStructuredText) |
| `include/` | host register header |
| `syn/` | elaboration, synthesis and layout configuration and SDC, timing and table scripts |
| `scripts/` | measurement table, mutant runner and the SFU table generator |
