Architecture
============

Aboyne-SM is one SIMT streaming multiprocessor for a GPU compute die. A host
queues kernel descriptors over AXI4-Lite, the SM splits each grid into CTAs,
gives every CTA registers, shared memory and warp slots, and runs its warps
until they exit. Every thread is an RV32IMF hart with the SIMT extension of
the instruction set document. Memory is reached through one AXI4 master
toward the L2, and one level interrupt reports kernel completion, faults and
debug halts. There is one clock (``clk``, 400 MHz) and one active-low
synchronous reset, and no clock-domain crossing.

The design is organised around register-file energy. Most operands come from
a small register file cache (RFC) in front of a large banked main register
file (MRF). Values that the compiler marks dead are dropped from the RFC
without a write-back, and a two-level scheduler keeps only a few warps
active, so that the RFC can stay small. The mechanisms follow "Energy-efficient
Mechanisms for Managing Thread Context in Throughput Processors" (sections 3
and 4), with the sizes and rules of this design.

Block diagram
-------------

.. code-block:: text

                 AXI4-Lite           irq
                     |                ^
              +------v----------------+------+
              |  aby_ctrl: registers, queue,  |
              |  CTA dispatch, faults, debug  |
              +--+---------+--------------+---+
                 | launch  | context      | hidden register
     +-----------v--+   +--v-----------+  |
     |  aby_fetch   |-->|  aby_sched   |  |
     |  I-cache,    |   |  pools,      |  |
     |  decode,     |   |  scoreboard, |  |
     |  buffers     |   |  issue       |  |
     +----^-----^---+   +--+-----^-----+  |
          |     |redirect  |issue |done   |
          |  +--+-------+  |      |       |
          |  | aby_simt |  |  +---+-------v-------------------+
          |  | stack,   |  +->|  aby_rfc  (R and W stages)    |
          |  | masks,   |     +---+---------------------^-----+
          |  | barriers |         | operands            | results
          |  +----^-----+     +---v---------------------+-----+
          |       |branch     |  aby_mrf: write queue, banks, |
          |       |           |  collectors, dispatch         |
          |       |           +--+--------+--------+-------+--+
          |       |              |        |        |       |
          |  +----+----+   +-----v--+ +---v----+ +-v-----+ |
          |  | aby_alu |<--+        | |aby_fpu | |aby_div| |
          |  +---------+   |        | |FMA,SFU | +-------+ |
          |                |        | +--------+           |
          |  ifill     +---v--------v-------+              |
          +------------+  aby_lsu           |<-------------+
          |            |  shared memory     |
          |            +---------+----------+
          |                      | lines
          |            +---------v----------+
          +------------+  aby_l1d           |
                       |  L1, MSHRs, AXI4   |
                       +---------+----------+
                                 |
                             AXI4 master to the L2

Builds
------

Both builds come from one RTL tree. The configuration package
(``rtl/cfg/large`` or ``rtl/cfg/small``) selects the sizes, and every
datapath is ``LANES`` wide. The small build keeps the 32-thread warp and
runs it on 16 lanes in two beats.

.. list-table::
   :header-rows: 1

   * - parameter
     - large
     - small
   * - lanes, beats per warp instruction
     - 32, 1
     - 16, 2
   * - resident warps, default active pool
     - 48, 8
     - 16, 4
   * - active-pool limit at run time
     - 2 to 48
     - 2 to 16
   * - RFC warp slots, six entries per thread each
     - 8
     - 4
   * - MRF
     - 128 KB in 32 banks, 4 logical banks
     - 32 KB in 8 banks, 2 logical banks
   * - operand collectors
     - 4
     - 4
   * - issue per cycle
     - 2, at most one to the FP lanes
     - 1
   * - shared memory
     - 64 KB in 32 banks
     - 16 KB in 16 banks
   * - L1 data cache
     - 32 KB, 4-way, 64 MSHRs
     - 8 KB, 4-way, 16 MSHRs
   * - instruction cache
     - 16 KB, 4-way
     - 16 KB, 4-way
   * - resident CTAs
     - 16
     - 8
   * - SFU lanes, divider lanes
     - 8, 8
     - 4, 4

The large build issues two instructions a cycle because an RV32F SGEMM inner
loop cannot be more than about 69% FMAs (the accumulators and operands of a
register tile have to fit in 32 FP registers), so the FP lanes get an issue
slot of their own. In the small build each instruction holds its unit for two
cycles, which gives the same overlap from a single issue slot.

Units
-----

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``aby_ctrl``
     - AXI4-Lite registers, kernel queue, CTA dispatch and resource carve-out, warp launch, fault record, debug, counters, interrupt
   * - ``aby_fetch``
     - instruction cache, decoder with illegal-encoding detection, two-entry instruction buffer per warp
   * - ``aby_sched``
     - pending and active pools, scoreboard, greedy-then-oldest issue, demotion and promotion
   * - ``aby_simt``
     - reconvergence stacks, active and live masks, branch resolution, barriers, warp exit
   * - ``aby_rfc``
     - RFC tags and data, source lookup, destination write at write-back, eviction, dead-value drop, bypass
   * - ``aby_mrf``
     - MRF banks, write queue, bank arbiter, operand collectors, dispatch
   * - ``aby_alu``
     - integer lanes, branch conditions, jump targets, thread identity
   * - ``aby_fpu``
     - FMA lanes, FP compare, convert and move, special-function unit, per-thread ``fcsr``
   * - ``aby_div``
     - integer division and FP divide and square root
   * - ``aby_lsu``
     - address checks, coalescer, shared memory, shared atomics
   * - ``aby_l1d``
     - L1 data cache, MSHR file, same-line ordering, global atomics, instruction fills, AXI4 master

Scheduler
---------

The scheduler keeps most warps pending and only a few active, so that the
RFC needs a slot for the active warps alone. A warp leaves the active pool
when its next instruction waits on a register that an L1 miss has marked
long-latency, at a barrier or on a FENCE, and it comes back when the wait is
over and the pool has room. Before it leaves, its work that can still touch
the RFC slot drains and the slot is written back. A pending warp that has
been ready for 64 cycles while the pool is full forces the longest-active
warp out, because warps that spin on shared memory never leave on their own.
Every starved warp gets a forced demotion of its own. A ready active warp
that has not issued for 64 cycles goes ahead of the greedy choice, least
recently issued first. The resulting issue and promotion bounds, as formulas
of the warp count, the active limit, the RFC slots and the drain latencies,
are in the microarchitecture document.

The pipeline, the register numbering and the promises made at each unit
boundary are in the microarchitecture document. The host-visible behaviour is
in the interface document, and the instruction set in the instruction set
document.
