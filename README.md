# Aboyne-SM

Aboyne-SM is a SIMT streaming multiprocessor for a GPU compute die, written in SystemVerilog. It
runs warps of 32 RV32IMF threads with a SIMT extension, and it is built around register-file
energy: a register file cache (RFC) with liveness hints sits in front of a banked main register
file (MRF), and a two-level warp scheduler keeps only a few warps active. The outside is one AXI4
master toward the L2 (256-bit data, 64 reads outstanding), one AXI4-Lite slave for the host and one
interrupt line. One RTL tree gives two builds: the large build (32 lanes, 48 warps) and the small
build (16 lanes issuing a 32-thread warp over two beats, 16 warps).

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

The documents are in `doc/`: the specification (Architecture, Microarchitecture, Instruction set,
Interface, Design review), Performance, Verification and Layout.

## Features

Every unit below is built and passes its own testbench on both builds, and the whole SM runs the
kernel suite, the directed cases and the random programs on both builds against the reference
model in `make test`. Figures in parentheses are those of the small build.

- Fetch and decode: 16 KB 4-way instruction cache with two data banks, two warps fetched a cycle, decode of RV32IMF, Zicsr (`fcsr`, `frm`, `fflags`), FENCE, AMO*.W, AMOCAS.W and the SIMT extension with illegal-encoding and register-allocation checks, and a two-entry buffer per warp whose second entry holds a static guess behind a control instruction (the target of a JAL or a backward branch, otherwise the fall-through), issued in the cycle after resolution when the resolved PC matches.
- Scheduler: pending and active pools (active limit 2 to 48, or 2 to 16), scoreboard over 64 registers with long-latency marks, greedy-then-oldest issue with a 64-cycle starvation bound (overdue warps least recently issued first), two issue slots in the large build, demotion and promotion with RFC flushes, an exact short-latency count from the load-store unit's address check, up to two integer, FP or divide instructions issued behind a warp's own unchecked memory instruction and discarded at the RFC if its check faults, pickers on the same-cycle ready bits (a warp issues in the cycle its head arrives or the cycle after its control instruction resolves), lazy barrier demotion (a barrier waiter keeps its place and RFC slot until a pending warp that could be promoted finds the pool full), forced demotion of warps active for 64 cycles while ready pending warps starve and no warp has been promoted for 64 cycles, CSR serialization, exit and kill after drain, debug halt, and issue and promotion bounds stated as formulas and checked in every test.
- SIMT control: 16-entry reconvergence stack per warp with overflow fault, divergent branches (backward branches run the fall-through lanes first), JALR groups, PRED, SSY/SYNC, EXIT, per-CTA barriers and misaligned-target faults. Branch outcomes leave the integer lanes from their first stage.
- Register file cache: 8 (4) slots of 6 entries per thread, a two-stage read (R1 registers the source match, R2 reads by the registered entry, with the matched entries pinned until R2 acts), destination match at write-back, entries that hold part of a register (results under a partial mask allocate, and a read that needs other threads merges through the write queue), FIFO victims that never take an entry written in the same cycle, entries freed at their DEAD hint with elided-write counting, demotion flush, bypass, and global-load data written at W like other results when the load-store unit returns it through write-back.
- Main register file: 32 (8) banks of four 256 x 32 macros, per-warp carve-out, written bits, one write queue searched by reads that retires one write per logical bank a cycle in per-register order, four collectors that dispatch in the cycle their last bank reads return, bank arbitration with conflict counting, and direct dispatch without a collector.
- Execution: integer lanes (two stages, per-lane clock gates), divider (integer and correctly rounded FDIV/FSQRT), FP lanes (four-stage FMA with all rounding modes and flags, compare, convert, move), 8 (4) SFU lanes (reciprocal, reciprocal square root, log2, exp2) taking one beat a cycle, and per-thread `fcsr`.
- Load-store: a pipeline that takes a warp memory instruction every cycle (every two cycles in the small build) and reports its address checks exactly two cycles later, then an in-order shared queue and an in-order global queue, 64 return tags, a coalescer sending one line request a cycle, one held result register that returns a global load whose threads share one line through write-back with its data (other global load and atomic data goes to the MRF write queue), stores done once the L1 has taken their lines, 64 KB (16 KB) shared memory in 32 (16) banks with broadcast and replay, and shared atomics.
- L1 and memory interface: 32 KB (8 KB) 4-way L1, 64 (16) MSHRs with merging, eight (four) line fill buffers, hits, merges, misses and store lines taken every cycle, a queue for direct R beats, same-line ordering, exclusive-pair global atomics with four line sequences in flight, FENCE, instruction fills through the MSHR file, and bus errors of stores and instruction fills recorded as faults.
- Control: AXI4-Lite registers (`include/aby_sm_regs.h`), four-entry kernel queue with launch validation, CTA dispatch with register, shared-memory and warp-slot accounting, fault record, debug reads, fourteen 64-bit counters (shared-memory replays and FMA issues among them) and the interrupt.

## Build and test

The flow uses Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, Python 3 with
`softfloatpy`, `gcc-riscv64-unknown-elf` for the kernels and `qemu-user` for the instruction-set
cross-check. Spike is not served by any package here, so `qemu-riscv32` from Debian's `qemu-user`,
an RV32IMF implementation written independently of this project, stands in for it. `.ci/run`
installs the packages and runs these targets with as many jobs as `nproc` gives:

```
make lint elab  # Verilator -Wall and slang, and Yosys elaboration (no latch, loop, undriven or multiply driven net), both builds,
                # and the reset guard of every assertion that looks back across an edge (scripts/aby_reset_guard.py)
make test       # unit testbenches and top-level tests of both builds, each simulator built once with coverage,
                # then the qemu cross-check and the coverage report of those same runs
make formal     # SymbiYosys proofs at 4 warps and 2 lanes (rtl/cfg/formal), run beside make test
make mutants    # the deliberate test bugs of dv/mutants/table.tsv, each on a copy
```

On a clean clone of this tree's code on 8 cores with an empty HOME, `make test` passed in 1,582 s and `make formal` by 1,856 s, on a machine loaded at the start of the run
(Verification, section Continuous integration). `make coverage` reports the coverage data of the last `make test` again. Outside CI:

```
make unit BUILD=large TEST=regpath                   # one unit testbench
make -f dv/top.mk BUILDS="small" TOP_TESTS="saxpy"   # chosen top-level cases
make measure BUILDS=large                            # targets 1 to 3 on the measurement cases
make random SEEDS=100-199                            # random programs of a seed range on both builds
make isa-check                                       # single-thread kernels against qemu-riscv32
make model                                           # Murphi model of the L1's same-line ordering and MSHR rules
make synth                                           # ASAP7 synthesis and slow-corner timing, then make synth-table
make pnr                                             # placement and routing of every unit with the stock flow, then make pnr-table
make gate-sim                                        # synthesized small build: cell check, saxpy, reset from unknown state
make lane-timing                                     # slow-corner timing of the FP lane modules at 2.5 ns
```

Every unit and top-level run starts from random initial state (`+verilator+rand+reset+2`) and
prints its seed in its log and its result line. `RAND_SEED=<seed>` repeats a run with that seed, for
example `make unit BUILD=large TEST=l1d RAND_SEED=1885638947` (Verification, section Initial state).

`make synth` and `make pnr` use the stock OpenROAD flow from one configuration and one SDC
(`syn/config.mk`, `syn/constraints.sdc`) with a 2,500 ps clock and separate minimum and maximum
delays on every port.

`make synth` synthesizes the small build whole and the large build's eleven units one by one at
full size, and times each netlist at the WC corner (Performance, section Timing). Each run is a
synthesis step and then a timing step. Up to `SYN_JOBS` steps (3) run at once, as long as the
memory reserved for them stays within `SYN_BUDGET_GB` (20). A synthesis step reserves
`SYN_MEMORY_GB` (2) and a timing step `STA_MEMORY_GB` (4), unless `SYN_MEMORY` in the Makefile
gives the run its own figures (8 and 20 GB for the whole small build), and either variable set on
the command line or in the environment applies to every run. A timing step that grows past its
figure is stopped and fails. `make synth-table` then collects the reports into
`build/synth/TABLE.txt`, and it fails if a run left no readable report, if the whole small build
or any unit has a negative worst setup slack, or if a unit boundary of the small build has no
timed path. The table lists hold but does not judge it, because synthesis times only the WC
corner on an ideal clock. Hold is signed off in layout.

`make pnr` lays out each of the eleven units on its own, in the reduced configuration
(`rtl/cfg/layout` or `rtl/cfg/narrow`) that the table `PNR_UNITS` in the Makefile gives it. No
unit fits a layout run here at full size, and the units of even the `layout` configuration add
up to far more cells than one run can route (Layout, section Layout runs). Layout times setup at
the WC corner and hold at the BC corner. Up to `PNR_JOBS` layouts run at once within
`PNR_BUDGET_GB`, and each has its own memory limit (`PNR_MEMORY_GB` or its table entry) and
wall-clock limit (`PNR_TIME_LIMIT`) and records in `pnr_status.txt` the stage it reached, its
peak memory and what stopped it. `make pnr` ends with `make pnr-table`, which reads every unit
into one table with a sign-off row for each unit and criterion. Both fail if a run fails, or if
any unit has a negative setup WNS at WC or hold WNS at BC, a DRC violation or an unrouted net
after detailed routing, or lacks any of these figures (Layout, section Sign-off).
`make pnr PNR_TOP=aby_div` lays out one unit, `PNR_BUILD` overrides the table's configuration,
and `make pnr PNR_BUILD=small PNR_TOP=aby_sm` takes the whole small build.

`make gate-sim` runs the small build's netlist in Icarus (Verification, section Gate-level
simulation).

## Measured results

Each figure is from the make target beside it, on this tree unless the tree column names the
commit it was measured on. The synthesis rows predate this tree's boundary budgets in the SDC and
were timed with 500 ps maximum delays on every unit port, and each layout row names its port
timing. Performance and Verification give the per-kernel, probe, unit throughput and gate-level
tables.

| result | figure | make target | tree |
|---|---|---|---|
| unit testbenches, both builds, from random initial state | 22 of 22 pass (11 units) | `make test` | this tree |
| top-level runs of the SM against the reference model, both builds, from random initial state | 249 of 251 pass (125 of 126 large, 124 of 125 small) and the 2 others are `div_fp_issue`, listed as a known failure; the model alone passes 266 of 266 | `make -f dv/top.mk` (in `make test`) | this tree |
| random programs outside CI, seeds 9 to 16 | 16 of 16 runs of the SM pass | `make random SEEDS=9-16` | 96616f5 |
| random programs outside CI, seeds 57 to 88 | 64 of 64 runs of the SM pass | `make random SEEDS=57-72`, `make random SEEDS=73-88` | 96616f5 |
| single-thread kernels against `qemu-riscv32` | 6 of 6 agree register by register | `make isa-check` (in `make test`) | this tree |
| line coverage of `rtl/`, both builds | 98.8% (lowest unit `aby_fetch` 97.0%), one exclusion | `make test` | this tree |
| branch coverage of `rtl/`, both builds | 99.8% | `make test` | this tree |
| cover points | 16 of 16 hit | `make test` | this tree |
| deliberate test bugs | 29 of 30 killed, M18 waived as equivalent | `make mutants` | this tree |
| pool conservation, issue bound, promotion bound at 4 warps and 2 lanes | proved unbounded (k-induction) | `make formal` | this tree |
| MRF half of register coherence | proved unbounded (k-induction) | `make formal` | this tree |
| RFC half of register coherence | control facts proved unbounded (`rfcpath:facts`, k-induction), values with no counterexample up to 6 cycles (`rfcpath:bmc`), and ten reach tasks meet hits, evictions, partial entries, merges, loads, held loads, DEAD hints, bypass and a flush walk, the deepest at step 14 | `make formal` | this tree |
| register coherence, RFC and MRF halves together | proved unbounded (k-induction) at 3 RFC entries a slot | `make formal FORMAL_TASKS="mrfpath:facts mrfpath:prove rfcpath:facts rfcpath:prove"` | 8cdf846, the RTL before the RFC's input buffers and credit ports |
| register coherence of the whole register path | no counterexample up to 7 cycles, a bound that holds no read of a value written by a unit | `make formal` | this tree |
| L1 ordering model | 504,824 states, no error, no deadlock | `make model` | before the eighth line fill buffer, whose rules are unchanged |
| target 1, MRF reads fall (35% or more), suite | large 42.3% | `make measure` | 96616f5 |
| target 1, MRF reads fall (35% or more), suite | small 34.4% | `make measure` | 96616f5 |
| target 1, MRF writes fall (45% or more), suite | large 31.9% | `make measure` | 96616f5 |
| target 1, MRF writes fall (45% or more), suite | small 22.1% | `make measure` | 96616f5 |
| target 2, cycles over all-active (5% or less) | large 9.2% (`msgemm`) to 29.0% (`mhistogram`) | `make measure` | 96616f5 |
| target 2, cycles over all-active (5% or less) | small 10.2% (`msgemm_small`) to 38.5% (`mreduction`) | `make measure` | 96616f5 |
| target 3, FMA issue (85% or more) | large 45.9% (`msgemm4x4`) | `make measure` | 96616f5 |
| target 3, FMA issue (85% or more) | small 16.8% (`msgemm4x4_small`) | `make measure` | 96616f5 |
| SFU error, worst over a dense sweep (2 ulp at most) | FRCP 0.877, FRSQRT 0.562, FLOG2 0.542, FEXP2 0.989 ulp | `make unit TEST=sfu` | this tree |
| FP lane slack at 2,500 ps, one lane, ideal clock | FMA +616.7 ps, compare and convert +1,260.9 ps, SFU +457.8 ps | `make lane-timing` | 96616f5 |
| `aby_rfc`, large build, worst setup slack at 2,500 ps with the unit port budgets | -773.2 ps (805,600 cells, 81,489 flops, 0 macros), 16.4 cells a stored bit with 7 read and 4 write ports | `make synth SYN_SMALL= SYN_LARGE=aby_rfc` | this tree |
| `aby_mrf`, same | -351.8 ps (970,858 cells, 51,256 flops, 128 macros) | `make synth SYN_SMALL= SYN_LARGE=aby_mrf` | this tree |
| `aby_sched`, same | +17.8 ps (175,763 cells, 19,361 flops, 0 macros) | `make synth SYN_SMALL= SYN_LARGE=aby_sched` | f8f5008, whose scheduler this tree keeps |
| `aby_ctrl`, same | +17.1 ps (69,487 cells, 7,604 flops, 0 macros) | `make synth SYN_SMALL= SYN_LARGE=aby_ctrl` | f8f5008, whose control unit this tree keeps |
| `aby_alu`, same | +17.7 ps (322,598 cells, 7,765 flops, 0 macros) | `make synth SYN_SMALL= SYN_LARGE=aby_alu` | f8f5008, whose integer lanes this tree keeps |
| `aby_div`, same | +17.1 ps (54,718 cells, 5,898 flops, 0 macros) | `make synth SYN_SMALL= SYN_LARGE=aby_div` | f8f5008, whose divider this tree keeps |
| `aby_l1d`, same | +25.7 ps (706,987 cells, 51,068 flops, 39 macros) | `make synth SYN_SMALL= SYN_LARGE=aby_l1d` | f8f5008, whose L1 this tree keeps |
| `aby_fetch`, same | +27.0 ps (172,060 cells, 18,163 flops, 16 macros) | `make synth SYN_SMALL= SYN_LARGE=aby_fetch` | f8f5008, whose fetch unit this tree keeps |
| `aby_fpu`, same | +7.7 ps (755,654 cells, 43,488 flops, 0 macros) | `make synth SYN_SMALL= SYN_LARGE=aby_fpu` | this tree |
| `aby_lsu`, same | -1,158.4 ps (629,277 cells, 53,602 flops, 64 macros), worst at the `count.smem_replay` output (33 cells after the shared queue's read pointer) | `make synth SYN_SMALL= SYN_LARGE=aby_lsu` | f8f5008, whose load-store unit this tree keeps |
| `aby_simt`, same | +26.0 ps (133,322 cells, 12,424 flops, 9 macros) | `make synth SYN_SMALL= SYN_LARGE=aby_simt` | f8f5008, whose SIMT control this tree keeps |
| whole small build, synthesis | 2,821,865 cells (191,705 flops, 204 clock gates, 82 fakeram macros), 349,467 um2 | `make synth SYN_SMALL=aby_sm SYN_LARGE= SYN_TIMING=0` | ced70fa |
| whole small build at 2,500 ps, repaired ports and wide nets, no wire delay | setup -787.9 ps (2,610,910 cells), every path under zero inside `aby_rfc` (R1 hit-data read, 79 cells) or ending there (`u_sched->u_rfc` -184.3 ps, `u_ctrl->u_rfc` -179.3 ps); the other 47 of 49 unit crossings +516.7 ps or more; hold +68.4 ps | `make synth SYN_SMALL=aby_sm SYN_LARGE= SYN_REUSE=1` | f8f5008 (the FP lanes' ready changed since) |
| whole small build's netlist, reset from unknown state in Icarus | passes, the 11 control outputs known from the last reset cycle on for 33 cycles | `make gate-reset` | ced70fa |
| whole small build's netlist, saxpy in Icarus | passes in 7,115 cycles, as the RTL does, final memory matches the model | `make gate-saxpy` | ced70fa |
| cell rewrites for gate-level simulation | 169 combinational cells proved equal to their Liberty functions, all 185 cells agree in both forms | `make gate-cells` | 0f93c0c |
| layout of the units, reduced parameters, with the unit port budgets, checked for sign-off | `aby_div` (`layout`) passes: setup +3.8 ps at WC, hold +8.2 ps at BC, no DRC violation or unrouted net, 12,814 cells, 4,278 s, 4.9 GB. `aby_alu` (`narrow`) passes: setup +8.1 ps, hold +4.7 ps, no DRC violation or unrouted net, 4,508 s, 5.3 GB (Layout) | `make pnr PNR_TOP=aby_div`; `aby_alu` by `syn/pnr.sh` with the hook before its second-round rule | this tree; `aby_alu` on the branch before the second-round rule of `syn/pnr_route_hold.tcl` |
| layout of the other nine units | not passed on this tree. `aby_simt` (`narrow`) was ended by the machine's out-of-memory killer in detailed routing at 4.9 GB while other jobs ran, `aby_sched` (`layout`) and `aby_rfc` (`narrow`) ran out their time limits, and the rest were not run (Layout) | `make pnr PNR_TOP=<unit>` | this tree |
| layout of the whole small build | not run, because it is 2.6 million cells; `make pnr` lays out every unit in a reduced configuration instead | | |

## Known issues

Each line is a missed target, a feature not yet built or a weakness found by a test, a probe or by
reading, with its reason. Failing top-level tests go in `dv/tests/known_failures.txt` (`div_fp_issue` on both builds).

- Target 1 misses writes in both builds and reads in the small build, because SGEMM's FMA accumulators, written around the RFC by rule 1 of the register path, and its demotion flushes decide the suite sums, and a read miss filling the RFC from the collector is not built (Performance, section Target 1).
- Target 2 is missed by every kernel of both builds, because the memory-bound limit holds memory work in flight and `mhistogram` waits on two chains of exclusive atomics behind the in-order global queue (Performance, section Target 2).
- Target 3 is missed, because four collectors held about three cycles an allocation cannot feed dual issue in the large build, and in the small build two-row source reads and two-cycle warp FMAs hold it under 50% (Performance, section Target 3).
- Memory-bound work (a memory instruction until its address check and the instructions issued behind it) is limited to three instructions in flight, counted from their pick, so that one collector and the dispatch registers always stay with other work (Design review, rows C1 and C2). It costs the large build up to 11 points of target 2 and 3.5 of target 3, and a dispatch register for memory instructions (row C5) or a release at acceptance, which would shorten what is counted, is not built.
- Divides can hold the collectors and dispatch registers the same way, because the divider takes one warp instruction at a time (radix 2, about 142 cycles a full warp in the large build), so several warps with divides could stop every warp of the small build for over 64 cycles. `div_fp_issue` shows it on both builds, where FP issue stops for 1,221 (large) and 1,055 (small) cycles while divides of four warps wait for the divider in collectors, and it is a listed known failure.
- The load-store unit reserves a global-queue place and a return tag for every instruction it takes, so global atomics that hold the L1 also hold back other warps' shared accesses at acceptance (Design review, row Q4). The delay has not been measured.
- Global atomics of one line take one exclusive round trip each, so a histogram whose bins fit in two lines has at most two sequences in flight.
- The L1 takes a long stream of store lines at one line every 5 cycles (four W beats and one issuer cycle), so scattered per-thread stores are slow, and random programs keep a 1,000,000-cycle watchdog and `regs_max` a 400,000-cycle one.
- The L1's whole-stream load figure (large 26.5 bytes a cycle) is below 32, because the first 200-cycle round trip is in it. The sustained figure after it is 31.9.
- `aby_rfc` misses 2,500 ps by 773.2 ps alone with the unit port budgets, the better of two attempts (-819.3 ps before R2's outputs were registered), because reading the hit data as R1 moves to R2 puts the FIFO and tag state, the source match, the entry select and the OR of the slots into one cycle that ends at R2's data register (80 cells). Reading in R2 into a registered output would add a cycle from issue to dispatch.
- `aby_mrf` misses 2,500 ps by 351.8 ps alone with the RFC's credit ports on its write queue, because a queue entry's valid flop runs through the bank's oldest-entry pick and the row select to the macro address pins (69 cells). Storing the row in the entry at push time is the planned fix (Microarchitecture, section Timing at 2.5 ns).
- `aby_lsu` misses 2,500 ps by 1,158.4 ps alone, because `count.smem_replay` and other outputs are computed after their flops (33 cells from the shared queue's read pointer), against the 200 ps of a registered port.
- The whole small build misses 2,500 ps by 787.9 ps, because of the RFC's R1 hit-data read above. Every other unit crossing has +516.7 ps or more. `make synth` therefore fails, as do its `aby_rfc`, `aby_mrf` and `aby_lsu` rows.
- `make synth` maps with `syn/abc_fast.script` instead of the flow's area script, because the choice step did not finish in an hour on the register-path and L1 units, so its slacks are somewhat pessimistic (about 9% more delay on an integer lane).
- The ports-only timing step (`STA_REPAIR=0`) is pessimistic, because it lacks the repair step's buffering and sizing of wide nets (`aby_lsu_l1d` +329.9 ps against +642.6 ps).
- Do not pass `-t` in `YOSYS_FLAGS` to `make synth`, because the flow reads module lists back from the Yosys output and the timestamps make it fail with "module not found".
- The flattened synthesis pass runs with `-nofsm`, because Yosys 0.69 crashes in `fsm_extract` on the flat small SM.
- `make gate-saxpy` runs in Icarus at about 2 cycles a second (about an hour for saxpy), because Verilator's first pass would need about 16 GB for the whole SM.
- The gate-level saxpy starts from zero, because from unknown state the netlist ran 11,000 cycles without finishing the kernel, which we take to be unknowns the gates cannot resolve (not traced to a flop).
- `make pnr` fails, because only `aby_div` and `aby_alu` pass sign-off on this tree. Each routed unit's registered outputs now get a hold repair with the routed wires after detailed routing (`syn/pnr_route_hold.tcl`), which closed hold on both. `aby_alu`'s figure is from the hook before its rule that a second round runs only while hold fails. `aby_sched`, `aby_simt` and `aby_ctrl` have not finished a layout with the repair (Layout).
- `aby_fetch` (36,384 cells in `narrow`), `aby_fpu` (39,814), `aby_mrf` (79,600 in `layout`), `aby_lsu` (87,267 in `narrow`) and `aby_l1d` (194,370) stay over 30,000 cells at every reduced configuration, because of sizes fixed in the RTL (16 KB instruction cache, 64 load-store return tags, the L1's per-word atomic engines and queue depths), and detailed routing needs about 0.3 GB per 1,000 cells, so they have not been laid out (Layout).
- `aby_rfc` (`narrow`) ran out its 7,200 s limit in global routing with setup at -733 ps, because its `issue.ready` is made from the `operand.ready` input in the same cycle (R2 fire to R1 move), which the 1,100 ps and 900 ps ready budgets cannot meet together. It is also the worst path of the small build's RFC (-791.1 ps).
- Unit ports are timed against a virtual clock with one insertion delay for every unit (300 ps at WC, 210 ps at BC), while the trees measured 379 to 552 ps in `aby_fetch`, 185 to 206 ps in `aby_div` and 283 to 318 ps in `aby_ctrl` at WC, so `aby_fetch` still needs hold buffers at its inputs and `aby_div` at its outputs. A figure per unit is not built.
- The whole small build is not laid out whole (Design review, rows D5 and H5), because it is 2.6 million cells and even the reduced whole SM of `rtl/cfg/layout` was 690,366, so `make pnr` lays out every unit on its own in a reduced configuration, as the requirements allow past 40,000 cells.
- Register coherence is proved on this tree for the MRF half only (`mrfpath`, unbounded). The RFC half (`rfcpath:facts` and `rfcpath:prove`) was proved unbounded on the RTL before this tree's RFC input buffers and credit ports, and on this tree only its control facts are proved unbounded (`rfcpath:facts`), while the value proof's induction step fails on an unreachable state that no written invariant excludes yet, so `make formal` checks the values by `rfcpath:bmc` to depth 6 with ten reach tasks, and `regpath:bmc`'s 7 cycles hold no read of a value written by a unit (Verification, section Formal proofs).
- A write in the MRF write queue waits for its bank as long as reads keep that bank busy while four or fewer entries are queued, because the bank arbiter lets writes go first only above four entries or when a read waits on the queue (Microarchitecture, section Bank arbiter). The regpath case `directed_held_write` holds one write past more than 90 pushes. A warp's exit and a killed CTA's release wait for its writes, so other warps reading that bank can delay them without a bound (found by reading, not measured at the top level).
- The `make formal` scheduler harness has one issue slot, so the large build's second greedy slot is covered only by the checker's one-hot assertion in simulation.
- The promotion-bound proof (`sched:progress` in `make formal`) holds each warp to 15 instructions in flight, because its fair environment needs a limit, while the design limits a warp's loads and atomics only by the 64 return tags. A warp with more in flight is covered only by the scheduler checker's bound in simulation.
- The counter cross-check holds the MRF write count against the MRF's RAM writes only as a range (one to 32 for each counted write), so a missed count is caught only where a case leaves no room, and producers other than the load-store unit are covered only by their own checkers. Elided writes have only an upper bound, because an RFC entry that holds some threads of a register is elided on its own.
- After a halt request is withdrawn, a forced or barrier demotion can pick a warp whose halt flush is already running, and counter 8 then counts a demotion for it (found by reading). The testbench's demotion range allows it.
- Counters 2, 3, 6 and 13 count discarded instructions, up to two past each faulting memory instruction and up to two for each warp of a killed CTA after the kill, because the pickers work from registered ready bits. The interface document states the window and every top-level test checks the counters against the model within it (Design review, row E2).
- In random programs with a fault, a store of the killed CTA in flight at the kill is checked only to leave its own or an older value, and words touched by an atomic in flight are left out of the final memory comparison, because the kill's timing decides them.
- A misaligned-JAL fault can reach SIMT control before the JAL's link write-back when write-back stalls for two or more cycles (found by reading), so the discarded link write could differ from the model's. `misaligned_jal` passes on both builds, but no probe has confirmed that its link write was still waiting.
- The regpath cases for Design review, rows V1 and V3 have been seen to fail only on copies of the RTL without their rules, and neither copy is in `make mutants`. `directed_hit_alloc` (row D4) has not been seen to fail on its own, because on the copy without its rule the older same-cycle victim case fails first. The directed test for an R lane held while the other lane's DEAD of the same warp fires is not written.
- The SIMT control's skip of its empty outcome queue and the L1's new accept rules have had no independent review.
- `make coverage` excludes the line points of the shared-atomic arms in `aby_lsu_smem.sv`, because Verilator 5.052 does not count the line point of a `case` arm that is a `return`. Their branch points count and are hit.
- M18 of the deliberate test bugs is waived as equivalent, because its extra loop iteration indexes out of range.
- Each top-level run has a 1,800 s wall-clock limit besides its cycle watchdog, so a heavily loaded host can fail a long case without a design fault (`random_3` and `random_5` of the large build missed the old 900 s limit in one run of this tree on a heavily loaded host, about 215,000 cycles each).
- A warp sits out the cycle after each of its picks, because the buffer pop leaves a flop, and every instruction gains a cycle at dispatch and at the RFC's write-back buffer. `make measure` has not been run on this tree, so the target figures above are from the tree before these boundary flops.
- The scheduler adds the last cycle's load-store completion back into a warp's short-latency count, a correction for a `done_long` that trails `done` by a cycle. In this tree `done_long` comes with `done`, so the correction only holds a demoting warp's flush back by a cycle after each load-store completion.
- `.ci/run` has not been timed on a 2-core machine, where everything takes two to three times as long.

## Repository layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `aby_large.f`, `aby_small.f` and `aby_checkers.f` file lists |
| `rtl/cfg/` | configuration packages of the two builds, of the two reduced layout configurations and of the formal proofs |
| `dv/` | testbenches, reference model, test cases, proofs, coverage, gate-level and mutant files (Verification, section Where things are) |
| `doc/` | specification, performance and verification documents (reStructuredText) |
| `include/` | host register header |
| `syn/` | elaboration, synthesis and layout configuration and SDC, timing and table scripts |
| `scripts/` | measurement table, mutant runner and the SFU table generator |
