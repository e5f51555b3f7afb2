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

Layout runs
-----------

A plain ``make pnr`` lays out all eleven units, each on its own and in the
configuration that the table ``PNR_UNITS`` in the Makefile gives it. Today
that is ``layout`` for ``aby_sched``, ``aby_div``, ``aby_mrf`` and
``aby_l1d``, and ``narrow`` for the other seven. Each unit goes through
``syn/pnr.sh``, which synthesizes it in its configuration, times the netlist
at WC as ``make synth`` does, and then runs the flow's floorplan, place, cts,
grt, route and finish stages.

The runs share the machine. ``syn/batch.py`` starts a run when fewer than
``PNR_JOBS`` are going and its memory limit, added to those of the runs
already going, stays within ``PNR_BUDGET_GB``. Runs start in the order of the
table, and one that does not fit yet waits while later ones that do fit
start. Every run is stopped at its own memory limit and at its wall-clock
limit, and a stopped run has failed. The log of each run is ``run.log`` in
its folder (``build/pnr/<configuration>/<unit>``), beside the
``pnr_status.txt`` that records each stage reached, its peak memory and what
stopped it.

.. list-table::
   :header-rows: 1

   * - variable
     - default
     - meaning
   * - ``PNR_JOBS``
     - 2
     - layouts at once
   * - ``PNR_BUDGET_GB``
     - 20
     - sum of the memory limits of the layouts running at once
   * - ``PNR_MEMORY_GB``
     - 10
     - memory limit of a layout, its timing step included. A third field in
       a ``PNR_UNITS`` entry gives a unit its own (``aby_ctrl:narrow:12``),
       unless ``PNR_MEMORY_GB`` is set on the command line or in the
       environment.
   * - ``PNR_TIME_LIMIT``
     - 5,400
     - wall-clock limit of a layout in seconds, synthesis included
   * - ``NUM_CORES``
     - cores divided by ``PNR_JOBS``
     - threads of each layout
   * - ``PNR_TOP``
     - every unit of ``PNR_UNITS``
     - the units to lay out
   * - ``PNR_BUILD``
     - the unit's entry in ``PNR_UNITS``
     - configuration of every unit laid out
   * - ``PNR_STAGES``
     - ``floorplan place cts grt route finish``
     - stages run after synthesis

For example, ``make pnr PNR_TOP=aby_div`` lays out the divider in
``layout``, ``make pnr PNR_TOP=aby_alu PNR_BUILD=layout`` takes the integer
lanes in ``layout`` instead of ``narrow``, and ``make pnr PNR_BUILD=small
PNR_TOP=aby_sm`` takes the whole small build. A run that stops after an early
stage (``PNR_STAGES=floorplan``) gives the figures of that stage and fails
sign-off, because it has no routed result.

Sign-off
--------

``make pnr`` ends with ``make pnr-table``, which reads every unit that was
laid out into one table (``build/pnr/TABLE.txt``). It gives each unit's
figures and then one sign-off table with a row for each unit and criterion
below. Both fail if any run failed or any unit misses a criterion. A figure
that is missing counts as a miss, and so do a unit that was not laid out and
a run that stopped before the end of its finish stage. Each miss gets its own
FAIL line, which names the unit.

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

Hold after routing
------------------

The flow repairs hold after clock tree synthesis and again after global
routing, with a margin of 20 ps (``HOLD_SLACK_MARGIN``) and with wire
parasitics estimated from the placement or the global routes. On the
registered outputs of the units that margin is not reached. At BC the output
flops of ``aby_alu`` are clocked about 99 ps after the edge, while the port
wants the data no earlier than 210 ps, so each of these flops drives its port
through a chain of six ``BUFx2`` hold buffers. A buffer gives about 12 ps at
BC and costs about 27 ps at WC, or 38 ps where it drives the port load. The
repairer adds a hold buffer only while the endpoint's setup slack is larger
than that WC delay. After global routing ``wb.data[2]`` had 40.3 ps of setup
slack, so the repair stopped at +12.3 ps of hold slack and logged RSZ-0064.
A larger margin does not move that limit, which is why
``HOLD_SLACK_MARGIN=40`` left ``aby_alu`` at -0.8 ps. The extracted wires of
the routed design then took 13 ps from these paths (-0.9 ps at
``wb.data[4]``).

We therefore repair hold once more on the routed design, where the extracted
wires leave room for further buffers. ``syn/pnr_route_hold.tcl`` runs after
detailed routing (``POST_DETAIL_ROUTE_TCL``). It extracts the wires with
OpenRCX as the final report does, and where the hold WNS at BC is under
10 ps (``ABY_ROUTE_HOLD_MARGIN``) it repairs hold to that margin with a
setup margin of zero. The new buffers are legalized, their global routes are
updated incrementally, and the design is routed again with the same router
settings. A second ``detailed_route`` in one process routes every net again
in this build, so the hook clears all signal wires first, and the second pass
takes about as long as the first. The first round repairs toward the margin,
and a later one runs only while hold still fails, because each round routes
the whole block again. The hook also stops when a repair adds no buffer, and
after two rounds (``ABY_ROUTE_HOLD_ROUNDS``). Before each round and at the end, the route log
gives the hold and setup WNS and the worst hold endpoints.

The 10 ps margin is a target, and the outputs seldom reach it for the reason
above, but every buffer that fits is added. The DRC count in the table is that
of the last routing pass, and the corner report and the unrouted nets are
taken from the final database as before.

Results
-------

The runs below were made with the hold repair after routing, with
``PNR_MEMORY_GB=8 NUM_CORES=3 PNR_TIME_LIMIT=5400 syn/pnr.sh <folder>
<configuration> <unit>`` (what ``make pnr`` runs) and read with
``make pnr-table``. The run time covers synthesis through the finish stage
on a machine shared with other jobs, and both routing passes are in it.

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
     - 1,598.0
     - 14,053
     - 32.9%
     - +8.1 / 0
     - +4.7 / 0
     - 0
     - 0
     - 3.17 / 5.23
     - 4,508
     - 5.3
     - met
   * - ``aby_div``
     - ``layout`` (11,539)
     - 1,453.5
     - 12,814
     - 32.1%
     - +3.8 / 0
     - +8.2 / 0
     - 0
     - 0
     - 2.89 / 4.63
     - 4,278
     - 4.9
     - met

``aby_div`` was made on this tree with ``PNR_TIME_LIMIT=6000
PNR_MEMORY_GB=7 make pnr PNR_TOP="aby_div aby_simt"``. In the same run
``aby_simt`` was ended in its first detailed routing pass by the machine's
out-of-memory killer at 4.9 GB while other jobs ran, so it has no figure.
``aby_sched`` ran out a 5,400 s limit in its second routing pass, and
``aby_ctrl`` has not been run with the repair.

In ``aby_alu`` the routed design started at -0.9 ps, the first round added
15 buffers and the routed result held +4.7 ps with setup at +8.1 ps. The
second round found no buffer that setup allowed. That run was made before
the hook learned to stop there, so it routed a third time with the same
netlist and the same result, which is part of its run time.

The runs below were made before the hold repair after routing, on tree
17b2d46 with ``PNR_MEMORY_GB=9 NUM_CORES=3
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

Each of these units was routed with no DRC violation and no unrouted net and
met setup, but missed hold at BC on a registered output (section Hold after
routing). The worst hold paths ended at ``wb.data[4]`` (``aby_alu``),
``fault.pc[4]`` (``aby_simt``), ``issue.inst[15]`` (``aby_sched``),
``wb.pc[13]`` (``aby_div``) and ``ctx.kparam[234]`` (``aby_ctrl``), whose
flops are clocked 85 to 127 ps after the edge at BC. After global routing the
flow's hold metric still gave +12.3 ps (``aby_alu``) and +19.0 to +20.1 ps
(the other four), and the extracted wires took all of it and 1 to 3 ps more
in the four smaller units, and 36.5 ps in ``aby_ctrl``.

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
