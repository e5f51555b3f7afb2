Layout
======

Every unit is placed and routed on its own with the stock OpenROAD flow on
ASAP7, from the same configuration and SDC that synthesis uses
(``syn/config.mk`` and ``syn/constraints.sdc``). A unit keeps its interface
ports, which the frontend flattens into one port per signal, so a layout
shows what the unit needs from its neighbours at the boundary. Setup is timed
at the slow corner (WC) and hold at the fast corner (BC).

A layout run here may take 9 GB and 3 threads, because the machine is shared.
Detailed routing decides the peak, and it grows by roughly 0.3 GB for every
1,000 standard cells. No unit of either build fits at full size, so we build
each unit from the same RTL at smaller parameters. ``rtl/cfg/layout`` has 4
threads on 2 lanes, 4 warps, 2 RFC slots, 2 MRF banks of 256 rows, one issue
slot, 2 CTAs, one SFU lane and 2 divider lanes, an 8 KB L1 with 32-byte reads,
4 MSHRs and 2 fill buffers, and 2 KB of shared memory in 2 banks.
``rtl/cfg/narrow`` is the same on one lane and 2 warps, with one divider lane
and one MRF lane a bank.

Port timing
-----------

Each unit port is held to its side of the boundary budget in the timing
table of the microarchitecture (Timing at 2.5 ns). A port driven from a flop
may use 200 ps, and the receiving unit gets 1,800 ps. The ready of a
valid/ready handshake is a same-cycle signal with 900 ps on the sending side
and 1,100 ps on the receiving side.

Inside the SM both ends of a unit port are clocked by the same tree. A unit
laid out alone has no neighbour, so the port delays are taken against a
virtual clock (``clk_ports``) that arrives as late as the unit's own flops
are expected to after clock tree synthesis. The SM's own ports are timed
against it as well. Before the tree exists, the core clock is ideal and
carries the same latency, so synthesis and ``make synth`` see the same
budgets as with the ideal edge (the timing report of ``aby_div`` in the small
build is unchanged). Once the flow propagates the core clock it drops
that ideal latency, while the virtual clock keeps its latency because it is
given as a source latency. A virtual clock's network latency would be
dropped there as well.

.. list-table::
   :header-rows: 1

   * - constraint
     - value
   * - clock period
     - 2,500 ps
   * - expected insertion delay, WC
     - 300 ps
   * - expected insertion delay, BC
     - 210 ps
   * - maximum input delay, registered port / ready
     - 700 / 1,400 ps
   * - maximum output delay, registered port / ready
     - 2,300 / 1,600 ps
   * - minimum input delay, every input
     - 50 ps
   * - minimum output delay, every output
     - 90 ps
   * - maximum delay on the SM's own ports
     - 500 ps

For example, a unit input that is loaded straight into a flop is launched at
300 + 50 ps by the virtual clock, and the flop is clocked at its own
insertion delay of about 300 ps at WC. The hold check therefore sees the
50 ps that the sending flop's clock-to-Q gives in the SM, instead of the
300 ps shortfall it saw when the ports were timed against the ideal edge.

The output minimum delay is not zero because the virtual clock has one
latency, which the hold check of an output uses at every corner. At BC the
unit's flops are clocked about 90 ps earlier than at WC, and so are the
neighbour's, so the difference is given back at the output. Otherwise every
registered output would be buffered for hold at BC. The BC figure keeps the
ratio of the two corners measured on the clock tree of ``aby_fetch`` (a mean
of 338 ps at BC against 488 ps at WC).

The one insertion delay is a compromise. ``aby_ctrl`` measured 283 to 318 ps
at WC, while the tree of ``aby_fetch`` around its 16 macros reaches 379 to
552 ps. Where a unit's tree is slower than 300 ps, its registered outputs
lose the difference in setup slack and its inputs need that much hold
buffering, as in the ideal-clock case but smaller.

Unit sizes
----------

The cell counts are those of the flow's synthesis step, which ``make pnr``
runs first. ``make synth SYN_SMALL=<unit> SYN_LARGE=`` gives the small build's
figure of a unit, and ``SYN_TIMING=0 syn/synth.sh build/synth <configuration>
<unit>`` gives it for a layout configuration. The units are listed by their
size in the large build.

.. list-table::
   :header-rows: 1

   * - unit
     - large
     - small
     - ``layout``
     - ``narrow``
   * - ``aby_div``
     - 51,092
     - 33,966
     - 11,539
     - does not elaborate
   * - ``aby_ctrl``
     - 66,335
     - 56,451
     - 29,450
     - 29,095
   * - ``aby_simt``
     - 133,288
     - 47,417
     - 21,008
     - 11,894
   * - ``aby_fetch``
     - 172,113
     - 77,492
     - 42,121
     - 36,384
   * - ``aby_sched``
     - 174,050
     - not synthesized
     - 10,627
     - 5,526
   * - ``aby_alu``
     - 320,396
     - 161,047
     - 22,226
     - 12,009
   * - ``aby_lsu``
     - 618,871
     - not synthesized
     - 88,323
     - 87,267
   * - ``aby_l1d``
     - 685,793
     - not synthesized
     - 194,371
     - 194,370
   * - ``aby_fpu``
     - 752,085
     - not synthesized
     - 54,655
     - 39,814
   * - ``aby_mrf``
     - 851,296
     - not synthesized
     - 79,600
     - does not elaborate
   * - ``aby_rfc``
     - 1,230,540
     - not synthesized
     - 31,734
     - 26,558

The small build's load-store unit and L1 together (``aby_lsu_l1d``) are
1,024,520 cells. ``aby_div`` does not elaborate with one divider lane, nor
``aby_mrf`` with one lane (its debug read takes a lane index of no bits), so
both are laid out in ``layout``.

Both layout configurations keep every RAM above 4,096 bits, the size from
which ``aby_sram_1p`` builds it from ``fakeram7_256x32`` macros. A smaller
RAM becomes a flop per bit and a read multiplexer, which costs more cells
than the same RAM at full size. The MRF therefore keeps its 256 rows, one
macro per lane. Shared memory has two banks of 256 words, and the L1 has the
small build's geometry, 16 sets with eight word columns of 256 rows. At the
earlier 32 MRF rows, 1 KB of shared memory and a 2 KB L1 these arrays were
flops, and the macros saved the following.

.. list-table::
   :header-rows: 1

   * - unit
     - configuration
     - cells with flop arrays
     - cells with macros
     - arrays that became macros
   * - ``aby_mrf``
     - ``layout``
     - 102,099
     - 79,600
     - 4 MRF lanes of 1,024 bits, 5,774 cells each
   * - ``aby_lsu``
     - ``narrow``
     - 133,111
     - 87,267
     - 2 shared memory banks of 4,096 bits, 23,009 cells each
   * - ``aby_l1d``
     - ``layout``
     - 279,505
     - 194,371
     - 8 L1 word columns of 2,048 bits, 11,522 cells each (the MSHRs grow from 5,334 to 12,249 cells with 16 sets instead of 4)

No other unit holds a RAM that these parameters size, and their counts are
unchanged (``aby_ctrl`` is 29,094 cells in ``narrow`` with the earlier
parameters and 29,095 now).

Units over 30,000 cells
-----------------------

A run of 9 to 10 GB routes about 30,000 cells (``aby_ctrl`` peaked at 10.1 GB
with 29,094), and five units stay above that in every configuration that
elaborates. Their size is set by parts that no parameter of the
configuration package reaches, as the synthesis statistics show.

.. list-table::
   :header-rows: 1

   * - unit
     - configuration (cells)
     - largest parts (cells)
     - what fixes their size
   * - ``aby_fetch``
     - ``narrow`` (36,384)
     - I-cache control 23,125, with 4,005 flops
     - the tags of 32 sets of 4 ways and the 1,024-bit line buffer, from the 16 KB ``ICACHE_BYTES`` of ``aby_pkg``
   * - ``aby_fpu``
     - ``narrow`` (39,814)
     - SFU lane 22,411 (its constant table 6,287), FMA 10,089
     - one FP lane and one SFU lane, the fewest the RTL takes
   * - ``aby_mrf``
     - ``layout`` (79,600)
     - collectors 32,692, write queue 28,278, dispatch 14,724
     - six holders of three whole-warp sources, four write ports and an 8-entry write queue searched by every source
   * - ``aby_lsu``
     - ``narrow`` (87,267)
     - return path 46,794, global and shared queues 21,197
     - the 64 tags of ``aby_lsu_pkg`` (5,269 flops) and the queue entries
   * - ``aby_l1d``
     - ``narrow`` (194,370)
     - atomics 82,224, reader 30,643, write queue 30,288, fill 18,502, MSHRs 12,249
     - 128-byte lines in four atomic slots, four write-queue entries and two fill buffers, with one atomic engine per word of the line

Each of these needs an RTL change before it fits. The I-cache size could be
taken from the configuration package like the L1's, which at 4 KB would keep
8 sets of tags and four data macros. The LSU tag count could be taken from it
as well, and the L1's atomic engine could work per thread instead of per word
of the line. The MRF collectors hold a whole warp per source, so they shrink
only with the thread count. ``aby_fpu`` is at its smallest and needs a run of
about 13 GB by the rate above, or its SFU lane laid out as a block of its own.

Every unit is laid out in ``narrow``, except ``aby_div`` and ``aby_mrf``,
which do not elaborate there, and ``aby_sched``, which already fits in
``layout``.

Sign-off
--------

``make pnr`` ends with ``make pnr-table``, which prints the run's figures
followed by a sign-off table, and both fail unless every criterion below is
met. A figure that is missing counts as a miss, and so does a run that
stopped before the end of its finish stage. Each miss gets its own FAIL line.

.. list-table::
   :header-rows: 1

   * - criterion
     - limit
     - read from
   * - setup WNS at WC
     - 0 ps or more
     - ``6_corners.rpt``, written by ``syn/pnr_corners.tcl`` after the final report
   * - hold WNS at BC
     - 0 ps or more
     - ``6_corners.rpt``
   * - DRC violations after detailed routing
     - 0
     - the router's ``detailedroute__route__drc_errors`` metric
   * - unrouted nets
     - 0
     - ``syn/pnr_unrouted.tcl`` on ``6_final.odb``

The router publishes no count of unrouted nets, and the flow's own check
after detailed routing only answers yes or no. We count them on the final
database by the same rule (a signal net with two or more pins and no wire),
and a count that disagrees with that check fails the table. A slack that the
corner report rounds to -0.0 ps is negative and misses.

Results
-------

The runs below were made on tree 17b2d46 with ``PNR_MEMORY_GB=9 NUM_CORES=3
PNR_TIME_LIMIT=7200 make pnr PNR_BUILD=<configuration> PNR_TOP=<unit>``
(``PNR_MEMORY_GB=12 PNR_TIME_LIMIT=9000`` for ``aby_ctrl``, whose detailed
routing peaks at 10.1 GB) and read with ``make pnr-table``. The cell count
beside the configuration is the flow's synthesis result. The run time covers
synthesis through the finish stage, on a machine shared with other jobs.

.. list-table::
   :header-rows: 1

   * - unit
     - configuration (cells)
     - area (um2)
     - standard cells
     - utilization
     - setup WNS / TNS at WC (ps)
     - hold WNS / TNS at BC (ps)
     - DRC violations
     - unrouted nets
     - power WC / BC (mW)
     - run time (s)
     - peak memory (GB)
     - sign-off
   * - ``aby_alu``
     - ``narrow`` (12,009)
     - 1,590.6
     - 13,951
     - 32.7%
     - +27.2 / 0
     - -0.9 / -3.3
     - 0
     - 0
     - 3.17 / 5.22
     - 657
     - 4.9
     - missed (hold)
   * - ``aby_simt``
     - ``narrow`` (11,894)
     - 1,620.1
     - 12,720
     - 31.4%
     - +47.9 / 0
     - -2.4 / -32.9
     - 0
     - 0
     - 1.96 / 3.11
     - 702
     - 4.7
     - missed (hold)
   * - ``aby_sched``
     - ``layout`` (10,629)
     - 1,484.7
     - 12,490
     - 33.0%
     - +36.4 / 0
     - -2.5 / -35.6
     - 0
     - 0
     - 1.29 / 2.06
     - 1,089
     - 4.8
     - missed (hold)
   * - ``aby_div``
     - ``layout`` (11,539)
     - 1,444.0
     - 12,685
     - 31.9%
     - +39.4 / 0
     - -1.6 / -16.0
     - 0
     - 0
     - 2.88 / 4.62
     - 854
     - 4.5
     - missed (hold)
   * - ``aby_ctrl``
     - ``narrow`` (29,094)
     - 4,032.8
     - 30,952
     - 31.3%
     - +89.7 / 0
     - -16.5 / -3,346.5
     - 0
     - 0
     - 3.79 / 5.98
     - 1,499
     - 10.1
     - missed (hold)

Every unit is routed with no DRC violation and no unrouted net and meets
setup, but every unit misses hold at BC on a registered output. The worst
hold paths end at ``wb.data[4]`` (``aby_alu``), ``fault.pc[4]``
(``aby_simt``), ``issue.inst[15]`` (``aby_sched``), ``wb.pc[13]``
(``aby_div``) and ``ctx.kparam[234]`` (``aby_ctrl``). At BC these flops are
clocked 85 to 127 ps after the edge, against the 210 ps that the port timing
expects, so each registered output reaches its port through hold buffers
(60 to 75 ps in the four smaller units). The flow repairs hold only up to
global routing, where its hold metric still gave +12.3 ps (``aby_alu``) and
+19.0 to +20.1 ps (the other four). The extracted wires of the routed paths
took all of it and 1 to 3 ps more in the four smaller units, and 36.5 ps in
``aby_ctrl``.

A second run of ``aby_alu`` with twice the hold margin
(``HOLD_SLACK_MARGIN=40 make pnr PNR_BUILD=narrow PNR_TOP=aby_alu``, then
``make pnr-table``, on 17b2d46) ended at -0.8 ps (TNS -2.4 ps) with setup at
+19.9 ps, no DRC violation and no unrouted net. A larger margin therefore
does not close these outputs. They need a port timing that follows each
unit's own tree, or a hold repair after detailed routing, which the flow here
does not run.

Run on 96616f5
--------------

The run below was made on tree 96616f5, with the virtual port clock and the
per-port budgets but before the boundary flops of ``aby_fetch``. It was not
routed, so it has no sign-off figure. It was made with ``PNR_MEMORY_GB=9
NUM_CORES=3 make pnr PNR_BUILD=narrow PNR_TOP=aby_fetch`` and read with
``make pnr-table``, and the run time covers synthesis through the last stage
reached.

.. list-table::
   :header-rows: 1

   * - unit
     - configuration (cells)
     - why this size
     - area (um2)
     - utilization
     - setup WNS / TNS at WC (ps)
     - hold WNS at BC (ps)
     - DRC violations
     - run time (s)
     - peak memory (GB)
     - stage reached
   * - ``aby_fetch``
     - ``narrow`` (36,503)
     - the smallest configuration, because the line buffer and the 16 cache macros do not shrink
     - 10,834.4
     - 31.3%
     - -922.3 / -104,324
     - +44.0 (flow's metric after global routing)
     - not routed
     - 3,440
     - 9.1
     - stopped at the 9 GB limit 10% into the first detailed routing pass

The clock tree step of ``aby_fetch`` shows what the virtual clock changes.
Its hold repair found 1,095 endpoints at up to -101.8 ps, inserted 1,476
buffers and closed hold. With the ports on the ideal edge the same step had
found 1,997 endpoints at up to -366 ps and stopped at the repairer's buffer
limit after 7,736 buffers with -93.8 ps left. The remaining hold repair is
there because this unit's tree is slower than 300 ps (379 to 552 ps at WC).

Every setup failure of ``aby_fetch`` is at an output, while its paths
between flops keep +409.2 ps and its paths from inputs +129.3 ps (placement
parasitics after global routing). The 32 debug outputs (``dbg.pc``) are a
same-cycle read selected by ``dbg.sel_warp`` and miss by about 904 ps, and
the 267 outputs of ``ibuf.head`` are a multiplexed read of the instruction
buffer that misses the 200 ps of a registered port by up to 413 ps. Neither
can be met by layout. Each needs a registered output or a same-cycle entry
in the budget.

The detailed routing of ``aby_fetch`` needs more than the 9 GB. It reached
9.1 GB a tenth of the way through its first pass with 40,544 standard
cells, and ``narrow`` is its smallest configuration.

Units not laid out
------------------

The RTL of the RFC, the MRF and the scheduler is being changed, so they wait
for that work. Under the earlier SDC ``aby_rfc`` in ``narrow`` was still in
the setup repair of its clock tree step at -736.9 ps, and ``aby_mrf`` in
``layout`` stopped in the hold repair after its clock tree. ``aby_fpu`` in
``narrow`` (39,571 cells) passed its 10 GB limit 70% of the way through its
first detailed routing pass, and ``aby_lsu`` in ``narrow`` (131,709 cells)
was run through global routing only, because its detailed routing would need
about 43 GB. ``aby_l1d`` (194,371 cells in ``layout``) has not been run.

The whole small build has not been laid out. After synthesis it has
2,821,865 cells, and its run waits for a machine with the memory to spare.
