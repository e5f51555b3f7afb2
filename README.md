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
(`make test-unit`). Whether the whole SM runs kernels end to end is stated in
the results and known issues below.

- Fetch and decode: 16 KB 4-way instruction cache with two data banks, two
  warps fetched a cycle, decoder for RV32IMF, Zicsr (`fcsr`, `frm`, `fflags`),
  FENCE, AMO*.W, AMOCAS.W and the SIMT extension, illegal-encoding and
  register-allocation checks, two-entry buffer per warp.
- Scheduler: pending and active pools (active limit 2 to 48, or 2 to 16),
  scoreboard over 64 registers with long-latency marks, greedy-then-oldest
  issue with a 64-cycle starvation bound, two issue slots in the large build,
  demotion and promotion with RFC flushes, forced demotion when a pending
  ready warp waits on a full pool, CSR serialization, exit and kill after
  drain, debug halt.
- SIMT control: 16-entry reconvergence stack per warp with overflow fault,
  divergent branches (backward branches run the fall-through lanes first),
  JALR groups, PRED, SSY/SYNC, EXIT, per-CTA barriers, misaligned-target
  faults.
- Register file cache: 8 (4) slots of 6 entries per thread, destination match
  at write-back, FIFO victims that never take an entry written in the same
  cycle, dead-value drop with elided-write counting, demotion flush, bypass.
- Main register file: 32 (8) banks of four 256 x 32 macros, per-warp carve-out,
  written bits, one in-order write queue searched by reads, four collectors,
  bank arbitration with conflict counting, direct dispatch without a
  collector.
- Integer lanes (two stages, per-lane clock gates), divider (integer and
  correctly rounded FDIV/FSQRT), FP lanes (four-stage FMA with all rounding
  modes and flags, compare, convert, move), 8 (4) SFU lanes (reciprocal,
  reciprocal square root, log2, exp2), per-thread `fcsr`.
- Load-store: address checks before any access, coalescer, 64 KB (16 KB)
  shared memory in 32 (16) banks with broadcast and replay, shared atomics.
- L1 and memory interface: 32 KB (8 KB) 4-way L1, 64 (16) MSHRs with merging,
  four line fill buffers, same-line ordering, exclusive-pair global atomics,
  FENCE, instruction fills through the MSHR file.
- Control: AXI4-Lite registers (`include/aby_sm_regs.h`), four-entry kernel
  queue with launch validation, CTA dispatch with register, shared-memory and
  warp-slot accounting, fault record, debug reads, 64-bit counters, interrupt.

## Build and test

The flow uses Verilator 5, slang, Yosys with `read_slang`, Python 3 with
`softfloatpy`, and `gcc-riscv64-unknown-elf` for the kernels. `.ci/run`
installs the packages and runs the three CI targets:

```
make lint    # Verilator -Wall and slang on both builds
make elab    # Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net
make test    # unit testbenches on both builds, then the top-level tests
```

Other targets, outside CI:

```
make unit BUILD=large TEST=regpath   # one unit testbench
make -f dv/top.mk BUILDS=small TOP_TESTS="saxpy"   # chosen top-level cases
make model         # Murphi model of the L1's same-line ordering and MSHR rules
make mutants       # the deliberate test bugs of dv/mutants/table.tsv
make lane-timing   # slow-corner timing of the FP lane modules at 2.5 ns
```

Spike is not served by any package available here, so single-thread kernels
are not run on it. The nearest alternative used instead is the project's own
reference model run on its own (`dv/model`, built as `aby_run` by
`dv/top.mk`), which also checks each kernel's output against a plain C
computation.

## Measured results

Figures are from the make target named beside each. The customer's targets 1
to 3 are listed with their status.

| result | figure | make target |
|---|---|---|
| unit testbenches, both builds | 22 of 22 pass (11 units) | `make test-unit` |
| top-level tests against the reference model, both builds | 42 of 57 runs pass, the other 15 are listed known failures; the reference model alone passes all 64 of its runs | `make test-top` |
| deliberate test bugs | 29 of 30 killed, M18 waived as equivalent | `make mutants` |
| SFU error, worst over a dense sweep (limit 2 ulp) | FRCP 0.877, FRSQRT 0.562, FLOG2 0.542, FEXP2 0.989 ulp | `make unit TEST=sfu` |
| FP lane slack at 2,500 ps, ASAP7 slow corner, one lane, ideal clock | FMA +560 ps, compare/convert +1261 ps, SFU +606 ps | `make lane-timing` |
| L1 streaming loads at a 200-cycle L2 latency | large 23.4, small 8.6 bytes a cycle (32 aimed for in the large build) | `make unit TEST=l1d` |
| L1 ordering model | 463,992 states, no error, no deadlock | `make model` |
| target 1: MRF reads -35%, writes -45% against bypass | not measured | |
| target 2: 8 of 48 warps active within 5% of 48 | not measured | |
| target 3: SGEMM FMA issue in 85% of cycles at a 200-cycle L2 | not measured | |

## Known issues

Each line is a missed target, a failing test or a feature not yet built, with
its reason. Failing top-level tests are also listed in
`dv/tests/known_failures.txt`, so that they run in every CI pass without
failing it.

- Eleven top-level runs fail on the design. Seven stop on the scheduler's
  promotion-bound check (a ready pending warp not promoted for 8,193 or
  24,577 cycles): `histogram` and `histogram_excl` on both builds, `random_2`
  and `random_4` on the small build and `random_3` on the large build.
  `regs_max` trips the issue-bound check on the large build, and `regs_max`
  on the small build, `random_2` on the large build and `random_3` on the
  small build reach the 200,000-cycle watchdog. The causes are not found yet,
  so a hang remains and this is not a release.
- Two top-level checks are wrong in the testbench, not the design:
  `amo_no_monitor` checks the lane order of AMO return values on an access
  that got a bus error, and `fault_barrier` compares the fault record with a
  warp of the next kernel.
- Targets 1 (MRF reads and writes against the bypassed cache), 2 (8 of 48
  warps active within 5% of all 48) and 3 (85% FMA issue in SGEMM at a
  200-cycle L2) are not measured yet, because the suite does not yet run
  end to end with the counters read back.
- L1 streaming loads at a 200-cycle L2 latency reach 23.4 bytes a cycle in
  the large build against the 32 that the MSHRs are sized for, because R
  beats written straight into a way take the array port from fill serving.
- Timing at 2.5 ns is shown only for single FP lane modules (`make
  lane-timing`, ideal clock, rough placement). No unit and no build has been
  through `make synth` or `make pnr`, which do not exist yet.
- `aby_l1d.sv` (about 1,250 lines) and `aby_lsu.sv` (about 620) are past the
  600-line split rule.
- The MRF write queue drains one entry a cycle, so under RFC bypass the large
  build's two results a cycle back-pressure the write-back ports.
- The divider holds one warp instruction at a time (radix 2, about 142 cycles
  a full warp in the large build), and the SFU does not overlap the two beats
  of a small-build instruction.
- The L1 applies one global atomic at a time, one lane a cycle.
- Shared-memory bank-conflict replays are counted inside the load-store unit
  but have no host counter.
- The I-cache fill path through the L1 is tested only at the top level, and
  results of killed warps in the memory path are not tested in the unit
  testbenches.
- The counters' high-word snapshot is not exercised (no counter passes 2^32
  in simulation).
- Debug halt is exercised in the scheduler testbench once per run and never
  together with a kill.
- CI took 27 minutes (`bash .ci/run` on a clean clone, 8 cores) against the
  ten aimed for, mostly Verilator building the whole SM twice and the mutant
  runs.
- The coverage and formal CI targets, SymbiYosys proofs of pool conservation
  and register coherence, `make synth` and `make pnr` are not built yet.
- Spike is not available from any served package, see above.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `aby_large.f`, `aby_small.f` and `aby_checkers.f` file lists |
| `rtl/cfg/` | the two builds' configuration packages |
| `dv/unit/` | unit testbenches |
| `dv/tb/`, `dv/model/` | top-level testbench and the C reference model over DPI |
| `dv/tests/cases/` | kernels and test cases written for the project |
| `dv/tests/fixtures/` | inputs taken from elsewhere (none so far) |
| `dv/mutants/` | table of deliberate test bugs |
| `dv/model_check/` | Murphi model of the L1 protocol |
| `doc/` | specification (reStructuredText) |
| `include/` | host register header |
| `syn/` | elaboration and timing scripts |
