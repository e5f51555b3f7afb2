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
  check, forced demotions of warps active for 64 cycles while ready pending
  warps starve, CSR serialization, exit and kill after drain, debug halt,
  issue and promotion bounds stated as formulas and checked in every test.
- SIMT control: 16-entry reconvergence stack per warp with overflow fault,
  divergent branches (backward branches run the fall-through lanes first),
  JALR groups, PRED, SSY/SYNC, EXIT, per-CTA barriers, misaligned-target
  faults.
- Register file cache: 8 (4) slots of 6 entries per thread, destination match
  at write-back, FIFO victims that never take an entry written in the same
  cycle, dead-value drop with elided-write counting, demotion flush, bypass.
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
  instruction fills through the MSHR file.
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
make mutants    # the deliberate test bugs of dv/mutants/table.tsv, each on a copy
make formal     # SymbiYosys proofs at 4 warps and 2 lanes (rtl/cfg/formal)
```

Other targets, outside CI:

```
make coverage                        # line, branch and cover-point coverage (fails, see the known issues)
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
| top-level tests against the reference model, both builds | 99 of 99 runs pass (50 large, 49 small), none listed as a known failure; the reference model alone passes all 110 of its runs | `make test-top` |
| random programs outside CI, seeds 9 to 24, both builds | 32 of 32 runs pass (seeds 13 to 18 on this tree, the others on the tree before the load-store write-back fix, where random_13 large and random_18 small stopped on that bug) | `make random SEEDS=9-24` |
| single-thread kernels against qemu-riscv32 | 6 of 6 programs agree register by register | `make isa-check` |
| coverage of `rtl/` over the unit tests and 12 top-level cases, both builds | 97.8% of line points and 99.3% of branches (`aby_lsu` lines 86.5%), no exclusions; 15 of 16 cover points hit, the five corner cases of the requirements among them | `make coverage` |
| deliberate test bugs | 28 of 29 killed, M18 waived as equivalent (run as two groups of units with `scripts/mutants.py run --tests`, which `make mutants` calls for all) | `make mutants` |
| proofs at 4 warps and 2 lanes | pool conservation and the issue bound proved unbounded by k-induction (116 s and 5 s) | `make formal` |
| SFU error, worst over a dense sweep (limit 2 ulp) | FRCP 0.877, FRSQRT 0.562, FLOG2 0.542, FEXP2 0.989 ulp | `make unit TEST=sfu` |
| SFU throughput | 64 back-to-back beats in 265 cycles | `make unit TEST=sfu` |
| MRF write queue at two results a cycle under bypass | large 1.89 writes retired a cycle with no write-back stall (1.00 and 1,085 stall cycles with one retire a cycle) | `make unit TEST=regpath` |
| L1 streaming loads at a 200-cycle L2 latency | large 26.3, small 8.5 bytes a cycle (32 aimed for in the large build) | `make unit TEST=l1d` |
| L1 histogram atomics at a 200-cycle L2 latency | large 0.45, small 0.44 lanes a cycle (0.11 with one atomic at a time) | `make unit TEST=l1d` |
| L1 ordering model | 504,824 states, no error, no deadlock | `make model` |
| FP lane slack at 2,500 ps, one lane, ideal clock, earlier tree | FMA +560 ps, compare/convert +1261 ps, SFU +606 ps | `make lane-timing` |
| synthesis at 2,500 ps, ASAP7 slow corner, no wire delay, large build | `aby_alu` +808 ps (461,585 cells), `aby_div` +1,245 ps (45,491), `aby_simt` +904 ps (89,516), `aby_sched` -184 ps (188,956); the other seven units and the small build not finished | `make synth` |

The targets were measured by `make measure` on the measurement cases of
`dv/tests/cases/measure`, each run against a fixed 200-cycle L2 with no
backpressure, with the counters read back over AXI4-Lite. Target 1 compares
the default run with the same run under RFC bypass, target 2 compares the
default active limit (8, small build 4) with all warps active (48, small
build 16), and target 3 is the FMA-issue counter over the cycle counter.

| kernel | build | MRF reads fall (35% aimed) | MRF writes fall (45% aimed) | cycles over all-active (5% at most) | FMA issue (85% aimed) |
|---|---|---|---|---|---|
| mbitonic | large | 20.4% | 11.6% | 9.4% | |
| mhistogram | large | 39.5% | 30.2% | 30.6% | |
| mreduction | large | 43.3% | 17.9% | 42.0% | |
| msaxpy | large | 36.2% | 29.5% | -0.4% | |
| msgemm | large | 6.1% | 2.5% | -1.4% | 15.1% |
| mstencil | large | 34.5% | 30.0% | 1.7% | |
| suite | large | 15.0% | 10.4% | | |
| mbitonic | small | 20.9% | 10.9% | 45.5% | |
| mhistogram | small | 40.1% | 31.9% | 20.0% | |
| mreduction | small | 43.8% | 19.5% | 63.7% | |
| msaxpy | small | 39.3% | 34.1% | 33.3% | |
| msgemm_small | small | 15.0% | 4.5% | 6.5% | 8.9% |
| mstencil | small | 32.3% | 30.3% | 28.1% | |
| suite | small | 20.4% | 11.1% | | |

## Known issues

Each line is a missed target, a feature not yet built or a weakness found by
a test, a probe or by reading, with its reason. Failing top-level tests would
be listed in `dv/tests/known_failures.txt`, which is empty now.

- Target 1 is missed on both builds. Over the suite, MRF reads fall 15.0%
  (large) and 20.4% (small) against 35%, and writes 10.4% and 11.1% against
  45%. SGEMM is the worst case (reads 6.1%, writes 2.5% in the large build),
  where an earlier run counted about 125,000 RFC read hits against 417,000
  misses and 27,000 demotions, each of which flushes the warp's RFC slot. The
  cause has not been analysed further.
- Target 2 is missed by `mbitonic` (9.4%), `mhistogram` (30.6%) and
  `mreduction` (42.0%) in the large build, and by all six kernels in the small
  build (6.5% to 63.7% at 4 against 16 active).
- Target 3 is missed. SGEMM issues an FMA in 15.1% of cycles in the large
  build and 8.9% in the small build. At 48 warps a warp has 20 registers, so
  the measurement SGEMM uses a 2 x 4 register tile, not the 4 x 4 tile that
  would let one k step's loads fit the non-FP issue slot.
- `aby_sched` misses 2,500 ps by 184 ps on the path from the instruction
  buffer heads through the scoreboard check and both issue pickers to
  `pop_warp` (`make synth`). No pipelining has been tried yet. The newer
  scheduler, with its extra age matrix and starvation logic, was not
  resynthesized.
- `make synth` finished only `aby_alu`, `aby_div`, `aby_simt` and
  `aby_sched` of the large build. `aby_rfc`, `aby_mrf`, `aby_l1d`, `aby_lsu`,
  `aby_fetch`, `aby_ctrl`, `aby_fpu` and the whole small build have no
  figures yet. The slacks are optimistic: no placement, no wire delay, an
  ideal clock, and the flow's single-pass ABC script because the speed script
  took about a minute per integer lane. Four register-path paths (RFC source
  read into the collectors, RFC hit to issue ready, MRF write row, MRF read
  arbitration) are estimated at 20 to 27 gate levels and are expected to need
  the pipelining planned in the microarchitecture.
- The gate-level targets (`make gate-sim`) have not run on a netlist, because
  the small build's synthesis has not finished. `make pnr` is not built.
- Yosys 0.69 crashes in `fsm_extract` on the flat small SM, so the flattened
  synthesis pass runs with `-nofsm`.
- `make formal` proves pool conservation and the issue bound only. The
  promotion bound (`sched:progress`) is undecided after 900 s with no
  counterexample, and register coherence (`regpath:bmc`) needs a depth of 10
  to check any read, which did not finish in 900 s with any engine. Neither
  task is in CI. The promotion bound leaves out drain cycles, which depend on
  the other units.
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
  issue slots, RFC hits and misses, L1 hits and misses and FMA issues exactly,
  and MRF reads and writes only within bounds from the MRF's RAM accesses.
  Elided writes, bank conflicts, demotions and shared-memory replays are not
  cross-checked, because neither the interfaces nor the RAM ports show them.
- The functional kernels (`saxpy`, `stencil`, `reduction`, `bitonic`,
  `histogram`, `sgemm`) lack 68 DEAD hints by the liveness check
  (`dv/gen/aby_liveness.py`). The measurement kernels have every hint.
- Injected faults in random programs are limited to one-warp CTAs, because in
  larger CTAs other warps can store between the fault's issue and the kill.
- The debug tests compare register reads with the model but cannot show from
  the ports that the values sat in the RFC or the write queue at the time.
- `make coverage` fails and is not in CI. The cover point `queue_full` (MRF
  write queue full) is no longer hit since the queue retires one write per
  logical bank a cycle, and no test drives it full yet. Line coverage of
  `aby_lsu` is 86.5%, below 90%, with the shared-atomic and byte and halfword
  arms of its functions shown unhit.
- The mutant table has 29 rows. M05 left it when its line was removed by the
  L1's atomic rework, and no new row has been drawn yet. M18 is waived as
  equivalent.
- `.ci/run` takes about 45 minutes on 8 cores against the half hour aimed
  for. A clean-clone run took 27 minutes to the end of `make test` (unit tests
  12, top-level tests 7, measurement 6), and the mutants (in two groups) and
  the proofs took about 12 and 3 minutes in separate runs under other load.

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
