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

RESULTS_TABLE

## Known issues

KNOWN_ISSUES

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
