Performance
===========

The SM has three performance targets, all measured on the kernel suite with
``make measure``. Every measurement case runs as a full top-level test against
a fixed 200-cycle L2 with no backpressure, and the figures are read from the
SM's own counters over AXI4-Lite at the end of the run. Each case runs three
times:

* at the build's default active limit (8 warps, 4 in the small build),
* with the RFC bypassed, for target 1,
* with every warp slot active (48, or 16 in the small build), for target 2.

Target 1 compares the MRF read and write counters of the default run with
those of the bypassed run. Target 2 compares the cycle counters of the
default and all-active runs. Target 3 is the FMA-issue counter over the cycle
counter. A missed target prints a ``MISS`` line and does not fail the run,
but a failed run, a wrong result or an unparsed figure does. The cases are
described in Test cases, section Measurement cases.

The suite has two SGEMMs in each build. ``msgemm`` and ``msgemm_small`` fill
every warp slot (48 and 16) at about 21 registers a thread, so they use a
2 x 4 register tile and serve targets 1 and 2. ``msgemm4x4`` and
``msgemm4x4_small`` use the 4 x 4 tile with 32 registers a warp (32 and 8
resident warps), double-buffered shared-memory tiles and early loads of the
next tile. They run at the default active limit only, carry target 3, and are
left out of the suite sums.

Targets
-------

The figures below are from ``make measure`` (both builds) on commit 96616f5,
before the unit boundary flops. The suite has not been measured since.
The suite rows are taken over the sums of the six suite kernels.

.. csv-table::
   :header: "kernel", "build", "MRF reads fall (35% or more)", "MRF writes fall (45% or more)", "cycles over all-active (5% or less)", "FMA issue (85% or more)"

   "``mbitonic``", "large", "46.1%", "40.9%", "11.1%", ""
   "``mhistogram``", "large", "53.5%", "34.0%", "29.0%", ""
   "``mreduction``", "large", "58.7%", "44.2%", "22.6%", ""
   "``msaxpy``", "large", "65.6%", "57.3%", "12.8%", ""
   "``msgemm``", "large", "35.3%", "21.4%", "9.2%", "33.1%"
   "``msgemm4x4``", "large", "", "", "", "45.9%"
   "``mstencil``", "large", "60.6%", "53.0%", "16.7%", ""
   "suite", "large", "42.3%", "31.9%", "", ""
   "``mbitonic``", "small", "40.3%", "25.9%", "35.8%", ""
   "``mhistogram``", "small", "54.2%", "34.6%", "13.6%", ""
   "``mreduction``", "small", "56.5%", "40.2%", "38.5%", ""
   "``msaxpy``", "small", "59.4%", "56.2%", "22.4%", ""
   "``msgemm_small``", "small", "26.9%", "11.8%", "10.2%", "12.1%"
   "``msgemm4x4_small``", "small", "", "", "", "16.8%"
   "``mstencil``", "small", "53.6%", "48.8%", "25.4%", ""
   "suite", "small", "34.4%", "22.1%", "", ""

In the large build ``msgemm`` takes 396,158 cycles at 8 active against
362,927 with all warps active, and ``mbitonic`` 181,474 against 163,401.

Target 1
~~~~~~~~

Reads meet the target in the large build's suite but not in the small
build's, and writes miss it in both builds. SGEMM decides the sums, because its 258,944 bypassed writes are most
of the large suite's 421,224. Most of ``msgemm``'s MRF writes are FMA
accumulators, which rule 1 of the register path writes around the RFC, and
most of the rest are demotion flushes (see the traffic table below). The held
result register already returns 90.1% of ``msgemm``'s global loads through
write-back, so loads are no longer a large share. The other refinement the
architecture names, a read miss that fills the RFC from the collector, is not
built.

Target 2
~~~~~~~~

Every kernel misses target 2 in both builds. One cost in the large build is
the limit on memory-bound work (Design review, rows C1 and C2). Work that waits for the load-store unit, that is a memory instruction
until its address check and the instructions its warp issues behind it, is
limited to three instructions in flight, and the limit counts an instruction
from its pick. A kernel with many memory instructions therefore issues fewer
of them at once even when the load-store unit could take them. By
``make measure`` the limit costs the large build up to 11 points of target 2
and 3.5 points of target 3. The small build's figures move by less than a
point in target 3 and by at most 3 points in target 2, except ``msaxpy``,
which gains 8. A dispatch register for memory instructions alone (Design
review, row C5), or a release when the load-store unit takes the instruction
rather than at its address check, would shorten what is counted. Neither is
built.

``mhistogram`` is limited by its global atomics. Each CTA ends by adding its
counts to 64 global bins on two lines, so the run's 64 AMOADD warp
instructions fall 32 on each line, and the L1 takes one exclusive round trip
of about 417 cycles for each. The run lasts as long as those two chains and
the gaps in them, which open while the next CTA has not yet reached its
merge. While an atomic waits at the head of the in-order global queue for its
line, the load-store unit refuses every dispatch once that queue is full
(Design review, row Q4). Letting other warps' requests pass an atomic that
the L1 refuses would help, but it changes the global queue's order and needs
its own review.

Target 3
~~~~~~~~

Target 3 is missed in both builds. In the large build the collectors are the
limit. In the collector table below each collector is held 3.18 cycles an
allocation in ``msgemm4x4``, so the four collectors give at most about 1.26
allocations a cycle against the 1.6 to 1.7 that Design review, row D1
estimates for SGEMM, and issue lanes found no free collector in 110,942 lane
cycles. More collectors or a shorter hold is the next step. In ``msgemm`` the FMAs picked behind an unchecked FLW count
against the memory-bound limit, so ready FP work that is not picked has
grown and waits for operands have fallen (Design review, row C4). The probes
do not see the limit, so a warp held by it shows as ready and not picked.

In the small build each source is read as two rows of one bank, so a
collector is held about ten cycles, and a warp FMA holds the FP lanes for two
cycles. The figure cannot exceed 50% there.

Unit throughput
---------------

The unit testbenches measure the rates below on their own units. The tree
column names the commit of a figure that was not measured on this tree.

.. csv-table::
   :header: "measurement", "figure", "make target", "tree"

   "SFU throughput", "64 back-to-back beats in 265 cycles", "``make unit TEST=sfu``", "this tree"
   "MRF write queue at two results a cycle under bypass", "large 1.90 writes retired a cycle, no write-back stall", "``make unit TEST=regpath``", "f4efd61"
   "shared loads, conflict-free stream", "large 256 loads in 256 cycles (1.000 a cycle), small 0.501 a cycle", "``make unit TEST=lsu``", "f4efd61"
   "L1 streaming loads at a 200-cycle L2 latency, 256 lines, whole stream", "large 26.5, small 8.5 bytes a cycle", "``make unit TEST=l1d``", "this tree"
   "the same stream after the first round trip", "large 31.9 of a 32.0 bound (R never held by the L1), small 10.8 bytes a cycle", "``make unit TEST=l1d``", "this tree"
   "L1 hitting loads taken a cycle", "large 1.00, small 0.26 (32 B a read)", "``make unit TEST=l1d``", "this tree"
   "L1 misses to distinct lines taken a cycle", "large 1.00, small 1.00", "``make unit TEST=l1d``", "this tree"
   "L1 store lines taken a cycle", "streams of 4 lines 1.00, of 32 lines 0.22", "``make unit TEST=l1d``", "this tree"
   "L1 histogram atomics at a 200-cycle L2 latency", "large 0.44, small 0.46 lanes a cycle", "``make unit TEST=l1d``", "this tree"
   "static guess in the instruction buffer", "a matching guess is at the head 1 cycle after resolution, and a mismatch refills in 4 cycles at the least (both asserted)", "``make unit TEST=fetch``", "f4efd61"
   "branch outcome and redirect", "the outcome leaves the integer lanes 1 cycle after acceptance, and the redirect follows 2 cycles later", "``make unit TEST=alu``, ``make unit TEST=simt``", "f4efd61"

A long stream of store lines is taken at one line every 5 cycles (four W
beats and one issuer cycle), so scattered per-thread stores are slow. The
whole-stream load figure is held down by the first 200-cycle round trip.

Where the cycles and MRF accesses go
------------------------------------

``make measure`` also prints tables from testbench probes that watch the
scheduler's, the register path's and the MRF's interfaces (Test cases,
section Probes). The probes keep their own copy of each warp's scoreboard,
control and address-check waits, so a wait they do not model (a CSR access,
a FENCE or a demotion's drain) is counted as "other" or "not picked". The
probe tables were not all printed on this tree, so each one names the
commit of the tree it was measured on.

MRF traffic
~~~~~~~~~~~

The table counts warp-register writes in the large build's default runs by
why they reach the MRF, and reads by the cause of the thread's last MRF
write. Global-load data that reaches W and is then written to the MRF (its
warp has no slot or is being flushed) keeps the cause "load", so the load
column holds every global-load write that reached the MRF. Under bypass every
write other than load data and launch is a result of a warp without the RFC,
and every read is a register never cached. Reads are split by thread, so a
warp read whose threads differ counts in parts. The small build's figures are
printed too, but they count beats and are not compared with the counters,
because a small-build register access takes one beat or two. Measured on the
tree of commit 922022a, before the memory-bound limit.

.. csv-table::
   :header: "kernel", "writes", "load", "launch", "evict", "flush", "FMA accumulator", "uncached", "reads", "never cached", "evicted", "flushed"

   "``mbitonic``", "24,190", "3,146", "1,088", "2,149", "17,764", "0", "43", "52,251", "10,656", "7,390", "34,205"
   "``mhistogram``", "4,323", "704", "256", "55", "3,272", "0", "36", "4,143", "1,085", "33", "3,025"
   "``mreduction``", "16,581", "1,174", "1,024", "958", "13,232", "0", "193", "25,891", "2,879", "116", "22,896"
   "``msaxpy``", "16,291", "8,344", "2,032", "0", "5,210", "0", "705", "17,880", "11,630", "0", "6,250"
   "``msgemm``", "198,780", "3,946", "128", "1,012", "62,599", "131,041", "54", "342,009", "135,387", "5,788", "200,834"
   "``msgemm4x4``", "194,055", "3,635", "64", "2,328", "56,949", "131,029", "50", "354,131", "134,863", "8,711", "210,557"
   "``mstencil``", "21,549", "6,969", "1,024", "4,463", "8,827", "0", "266", "23,743", "8,601", "4,961", "10,181"

No partial-mask or R-stage spill writes were seen in these kernels, and no
read found a partial entry. Because a held load takes an RFC entry, part of
what it saves in load writes comes back as evictions and flushes.

Held global loads
~~~~~~~~~~~~~~~~~

A global load qualifies for the held result register when its active
threads sit on one line, and it is captured when the register is free as its
line returns (probe line ``held loads``). A load captured while its warp has
no slot, or whose warp is flushed before the data arrives, still writes the
MRF. Default active pool, tree of commit 922022a.

.. csv-table::
   :header: "kernel", "build", "global loads", "on one line", "returned through write-back"

   "``mbitonic``", "large", "10,368", "10,368", "8,357 (80.6%)"
   "``mhistogram``", "large", "1,076", "1,076", "932 (86.6%)"
   "``mreduction``", "large", "2,176", "2,176", "2,001 (92.0%)"
   "``msaxpy``", "large", "14,224", "14,224", "10,177 (71.5%)"
   "``msgemm``", "large", "5,376", "5,376", "4,846 (90.1%)"
   "``msgemm4x4``", "large", "4,864", "4,864", "4,184 (86.0%)"
   "``mstencil``", "large", "11,168", "9,404", "7,102 (63.6%)"
   "``mbitonic``", "small", "10,368", "10,368", "9,600 (92.6%)"
   "``mhistogram``", "small", "1,076", "1,076", "993 (92.3%)"
   "``mreduction``", "small", "2,176", "2,176", "2,090 (96.0%)"
   "``msaxpy``", "small", "14,224", "14,224", "12,694 (89.2%)"
   "``msgemm_small``", "small", "10,752", "10,752", "8,490 (79.0%)"
   "``msgemm4x4_small``", "small", "6,848", "6,848", "5,385 (78.6%)"
   "``mstencil``", "small", "11,168", "9,404", "8,625 (77.2%)"

FP issue slot
~~~~~~~~~~~~~

Share of cycles at the default active pool. "Operands" is an FP instruction
ready at the scheduler whose operands are not yet collected. The last two
columns split "no FP instruction ready" for its two largest causes, an FP
instruction behind a control wait and a ready one not picked. Tree of commit
0de97b9, before the held global-load path and the memory-bound limit.

.. csv-table::
   :header: "kernel", "build", "FP issue", "no FP instruction ready", "operands", "FP lanes busy", "load-store back-pressure", "fetch", "of no FP ready: control wait", "of no FP ready: not picked"

   "``msgemm``", "large", "41.0%", "32.9%", "20.3%", "0.0%", "5.0%", "0.9%", "8.6%", "20.3%"
   "``msgemm4x4``", "large", "50.1%", "19.1%", "26.2%", "0.0%", "4.1%", "0.5%", "4.5%", "13.6%"
   "``mstencil``", "large", "8.1%", "78.3%", "0.0%", "0.0%", "0.1%", "13.5%", "21.3%", "9.8%"
   "``msgemm4x4_small``", "small", "17.3%", "42.2%", "39.2%", "0.5%", "0.5%", "0.2%", "9.7%", "14.5%"
   "``msgemm_small``", "small", "12.5%", "64.7%", "21.8%", "0.1%", "0.3%", "0.5%", "18.2%", "14.3%"
   "``mstencil``", "small", "3.5%", "83.4%", "9.1%", "0.0%", "0.9%", "3.1%", "10.1%", "3.1%"

Issue slot 0
~~~~~~~~~~~~

Share of slot cycles of issue slot 0 (integer, divide and load-store class)
in the large build, at the default active pool and with every warp active.
Tree of commit 0de97b9.

.. csv-table::
   :header: "kernel", "active", "used", "control wait", "check wait", "empty buffer", "short wait", "unit busy", "other"

   "``mbitonic``", "8", "72.1%", "1.2%", "0.0%", "2.0%", "1.0%", "11.1%", "12.5%"
   "``mbitonic``", "48", "75.8%", "1.4%", "0.0%", "2.1%", "0.1%", "18.3%", "2.1%"
   "``mhistogram``", "8", "63.8%", "0.4%", "0.0%", "1.2%", "1.2%", "17.9%", "15.4%"
   "``mhistogram``", "48", "72.1%", "0.3%", "0.0%", "1.2%", "0.2%", "19.1%", "6.9%"
   "``mreduction``", "8", "74.1%", "1.3%", "0.0%", "0.2%", "6.0%", "4.9%", "13.5%"
   "``mreduction``", "48", "91.2%", "0.1%", "0.0%", "0.2%", "0.1%", "7.8%", "0.5%"
   "``msaxpy``", "8", "80.3%", "0.1%", "0.0%", "0.3%", "1.6%", "10.8%", "7.0%"
   "``msaxpy``", "48", "89.5%", "0.0%", "0.0%", "0.3%", "0.1%", "9.4%", "0.7%"
   "``msgemm``", "8", "44.6%", "0.5%", "8.0%", "0.3%", "1.0%", "13.2%", "32.4%"
   "``msgemm``", "48", "44.5%", "0.3%", "12.6%", "0.4%", "0.9%", "23.0%", "18.2%"
   "``msgemm4x4``", "8", "35.5%", "0.8%", "17.8%", "1.5%", "1.5%", "6.3%", "36.5%"
   "``mstencil``", "8", "83.5%", "0.1%", "0.0%", "0.4%", "0.5%", "7.0%", "8.5%"
   "``mstencil``", "48", "92.5%", "0.1%", "0.0%", "0.4%", "0.0%", "6.2%", "0.8%"

Long-latency, barrier and promotion waits stay under 0.2% of slot cycles in
every large-build row. In the small build at 4 active, short waits take
11.1% (``mbitonic``) to 30.5% (``msaxpy``) of the slot cycles of the five
kernels other than SGEMM, against 0.5% to 10.0% at 16 active. Which of the
remaining losses the all-active runs hide better has not been measured.

Control latency
~~~~~~~~~~~~~~~

Cycles from a control instruction's issue to its warp's next issue (BAR and
EXIT left out), at the default active pool. Tree of commit f4efd61.

.. csv-table::
   :header: "kernel", "build", "count", "mean", "8 or less", "12 or less", "over 64"

   "``mbitonic``", "large", "52,696", "35.7", "11.4%", "67.8%", "5.0%"
   "``mhistogram``", "large", "3,136", "13.4", "18.6%", "85.2%", "0.7%"
   "``mreduction``", "large", "36,736", "10.8", "18.7%", "79.7%", "0.0%"
   "``msaxpy``", "large", "8,129", "18.9", "24.0%", "90.4%", "1.6%"
   "``msgemm``", "large", "2,048", "18.8", "3.1%", "84.8%", "1.5%"
   "``msgemm4x4``", "large", "1,024", "14.3", "9.0%", "89.5%", "1.5%"
   "``mstencil``", "large", "4,332", "66.0", "24.7%", "86.1%", "7.3%"
   "``mbitonic``", "small", "52,696", "42.0", "0.0%", "45.3%", "11.2%"
   "``mreduction``", "small", "36,736", "12.8", "0.0%", "67.6%", "0.6%"

No control latency below 8 cycles was seen. The static guess saves the
buffer refill, but between issue and resolution a control instruction still
passes R1, R2, collection or direct dispatch and the first integer stage, and
the warp's next instruction then needs its own pick.

Collectors
~~~~~~~~~~

The columns give the cycles a collector spends reading its sources, the
cycles lost to bank reads that lost arbitration (reads and write-queue writes
together) and the cycles its full operand set waited for the execution unit.
The last column counts the cycles in which an issue lane's R2 offered an
instruction that found no free collector. Default active pool, tree of commit
0de97b9.

.. csv-table::
   :header: "kernel", "build", "allocations a cycle", "held cycles an allocation", "of which reading", "lost bank reads", "waiting for the unit", "R2 offers refused (lane cycles)"

   "``mbitonic``", "large", "0.31", "3.02", "0.92", "0.01", "0.47", "7,463"
   "``mhistogram``", "large", "0.24", "3.43", "0.82", "0.00", "1.13", "938"
   "``mreduction``", "large", "0.26", "2.00", "0.87", "0.00", "0.00", "0"
   "``msaxpy``", "large", "0.28", "2.30", "0.90", "0.00", "0.27", "878"
   "``msgemm``", "large", "0.81", "3.01", "1.12", "0.11", "0.57", "139,521"
   "``msgemm4x4``", "large", "0.82", "3.18", "1.38", "0.30", "0.28", "110,942"
   "``mstencil``", "large", "0.46", "2.03", "0.84", "0.01", "0.03", "535"
   "``mbitonic``", "small", "0.18", "5.04", "1.68", "0.20", "0.22", "4,171"
   "``mhistogram``", "small", "0.15", "5.23", "1.43", "0.12", "0.42", "313"
   "``mreduction``", "small", "0.14", "4.62", "1.55", "0.14", "0.11", "225"
   "``msaxpy``", "small", "0.16", "5.89", "2.05", "0.14", "0.63", "1,713"
   "``msgemm4x4_small``", "small", "0.31", "10.15", "3.32", "3.36", "0.31", "355,448"
   "``msgemm_small``", "small", "0.32", "8.25", "2.68", "2.42", "0.37", "297,938"
   "``mstencil``", "small", "0.24", "5.61", "1.75", "0.54", "0.22", "5,059"

Timing
------

``make synth`` runs the stock OpenROAD flow's synthesis step from one
configuration and one SDC (``syn/config.mk``, ``syn/constraints.sdc``) with a
2,500 ps clock and separate minimum and maximum delays on every port. The
small build is synthesized whole. The large build is synthesized unit by unit
at full size, each unit with its interface ports flattened, and each unit
port is held to its side of the boundary budget of Microarchitecture,
section Timing at 2.5 ns:

.. csv-table::
   :header: "port", "sending unit (ps)", "receiving unit (ps)"

   "driven from a flop", "200", "1,800"
   "ready of a valid/ready handshake (name contains ``.`` and ``ready``)", "900", "1,100"
   "other same-cycle signals (``same_cycle_ports`` in the SDC)", "as listed", "as listed"

Both budgets of a boundary leave 500 ps for wires. The SM's own ports face the
L2 and the host and get 500 ps maximum delays. The unit figures of the README
that name an earlier commit were timed with the earlier SDC, which gave every
unit port a 500 ps maximum delay.

The synthesis step maps with ``syn/abc_fast.script`` (one ``&nf`` pass and no
choice computation) in place of the flow's area script, because the choice
step did not finish on the register-path and L1 units in an hour. The slacks
are somewhat pessimistic for it (about 9% more delay on an integer lane) and
optimistic for the lack of placement, wire delay and clock skew.

Options
~~~~~~~

.. csv-table::
   :header: "setting", "effect"

   "``STA_REPAIR=0``", "times the netlist without the repair step, keeping ABC's buffers and buffering only the ports, and its report and table row say so"
   "``SYN_REUSE=1``", "times the netlist of an earlier run again without synthesizing it (``make synth SYN_SMALL=aby_sm SYN_LARGE= SYN_REUSE=1 STA_REPAIR=0``)"
   "``STA_ENGINE=opensta``", "times the netlist in OpenSTA alone, from the Liberty files, the netlist and the SDC with no OpenROAD database, so nothing is buffered and the ports are driven and loaded as the SDC says"
   "``STA_MEMORY_GB``", "memory guard of either timing engine (20 GB by default), with the last stage reached and the peak in ``sta.log``"
   "``SYN_TIMING=0``", "stops after synthesis, for a netlist wanted only for gate-level simulation"

Do not pass ``-t`` in ``YOSYS_FLAGS``. The flow reads module lists back from
the Yosys output, and the timestamps make it fail with "module not found".
Yosys 0.69 crashes in ``fsm_extract`` on the flat small SM, so the flattened
synthesis pass runs with ``-nofsm``.

Whole small build
~~~~~~~~~~~~~~~~~

The small build was synthesized whole on the RTL of commit ced70fa, which is
before the memory-bound limit and the load-store return fix. The flow's
synthesis step gave 2,821,865 cells (191,705 flops, 204 clock gates and 82
fakeram macros) and 349,467 um2 in 43 min 13 s at 6.2 GB, and writing the
flow's database took another 1 min 36 s at 7.3 GB
(``make synth SYN_SMALL=aby_sm SYN_LARGE= SYN_TIMING=0``).

That netlist was timed in OpenSTA alone
(``make synth SYN_SMALL=aby_sm SYN_LARGE= SYN_REUSE=1 STA_ENGINE=opensta STA_MEMORY_GB=12``),
in 831 s at 10.4 GB under a 12 GB guard. The worst setup slack is
-1,782.5 ps and hold is +47.9 ps. The worst path starts at the RFC's R-stage
operand register (``u_rfc/u_rstage/operand.inst``) and ends at the enables of
the MRF's write-queue entries (``u_mrf/u_wq/entry_enable_q``), 92 cells deep.
The path report puts 64 of them in the RFC (its tag lookup, its W stage and
the write-queue port) and 28 in the entry allocation of the MRF write queue,
all in the same cycle. Write-back into the RFC's slot data, dispatch to the
FP lanes, and the load-store unit's and the control unit's paths into the
scheduler's in-flight count also miss (see the table below). Nothing is
buffered or repaired in this run, so a wide net keeps ABC's buffer chains,
and there is no wire delay.

OpenROAD's own timing does not fit the machine on the whole SM. The stock
step ran for over an hour past 10.7 GB on an earlier tree, and the
ports-only step (``STA_REPAIR=0``) was ended by the out-of-memory killer at
14.2 GB in its first timing update.

The table gives the worst path across each unit boundary in the OpenSTA run,
from a flop of the first unit to a flop of the last, through the outputs of
the unit between where there is one.

.. csv-table::
   :header: "boundary", "units", "slack (ps)", "cells on the path"

   "line request to the L1", "``u_lsu`` to ``u_l1d``", "+471.3", "42"
   "line return from the L1", "``u_l1d`` to ``u_lsu``", "+920.6", "39"
   "line request through the L1's accept and back", "``u_lsu`` to ``u_l1d`` to ``u_lsu``", "+805.9", "41"
   "dispatch to the integer lanes", "``u_mrf`` to ``u_alu``", "-146.8", "41"
   "dispatch to the FP lanes", "``u_mrf`` to ``u_fpu``", "-941.6", "55"
   "dispatch to the divider", "``u_mrf`` to ``u_div``", "+1,031.5", "33"
   "dispatch to the load-store unit", "``u_mrf`` to ``u_lsu``", "+632.9", "39"
   "write-back to the RFC from the integer lanes", "``u_alu`` to ``u_rfc``", "-365.8", "63"
   "write-back to the RFC from the FP lanes", "``u_fpu`` to ``u_rfc``", "-371.9", "63"
   "write-back to the RFC from the divider", "``u_div`` to ``u_rfc``", "-372.9", "63"
   "write-back to the RFC from the load-store unit", "``u_lsu`` to ``u_rfc``", "-894.6", "75"
   "RFC write queue to the MRF", "``u_rfc`` to ``u_mrf``", "-1,782.5", "92"
   "MRF to the RFC", "``u_mrf`` to ``u_rfc``", "-553.6", "45"
   "scheduler to the RFC", "``u_sched`` to ``u_rfc``", "-275.3", "61"
   "fetch to the scheduler", "``u_fetch`` to ``u_sched``", "+796.0", "38"
   "SIMT stack to the scheduler", "``u_simt`` to ``u_sched``", "+1,463.6", "21"
   "load-store unit to the scheduler", "``u_lsu`` to ``u_sched``", "-1,186.0", "90"
   "control to the scheduler", "``u_ctrl`` to ``u_sched``", "-849.5", "85"

Load-store unit and L1
~~~~~~~~~~~~~~~~~~~~~~

The small build's load-store unit and L1 were synthesized together as
``aby_lsu_l1d`` on the tree of commit b694d61, before the held global-load
path (``make synth SYN_SMALL=aby_lsu_l1d SYN_LARGE=``). The stock step and the
ports-only step, run by hand as ``syn/synth.sh`` runs it, compare as follows.
The ports-only step lacks the repair step's buffering and sizing of wide
nets, so it is pessimistic. Its crossing slacks are within 6 ps of the
whole-SM run above.

.. csv-table::
   :header: "figure", "stock step", "ports-only step"

   "cells, flops, macros", "1,024,520, 84,015, 31", ""
   "worst setup slack (ps)", "+642.6", "+329.9"
   "worst hold slack (ps)", "+68.4", ""
   "load-store unit to L1 (ps)", "+916.9", "+470.5"
   "L1 to load-store unit (ps)", "+1,012.8", "+918.8"
   "load-store unit through the L1's accept and back (ps)", "+1,064.7", "+800.1"
   "run", "", "334 s at 6.4 GB"

Register file cache
~~~~~~~~~~~~~~~~~~~

``aby_rfc`` misses 2,500 ps by 731.8 ps in unit synthesis of the large build
(``make synth SYN_SMALL= SYN_LARGE=aby_rfc``, tree of commit 008820e). Its read is split into R1 and R2, and its write-queue pushes go through
a registered push stage that sends each push's data a cycle after its grant.
The worst paths start at one of R2's registered hit entries
(``u_rstage/r2_hit_entry``) and end at the valid, cause, beat, register, mask
and sequence outputs of the two write-queue ports (``mrfwr0``, ``mrfwr1``),
63 cells deep. In the RTL the hit entries reach those outputs through R2's
pins, which remove entries from the victim ranks, and then through the W
stage's victim choice and the write-queue grant. The next step is to rank the
victims from a registered exclusion mask, computed a cycle ahead from R1's
move and R2's grants and action. The report does not list the cells of the
path, so this reading is not yet confirmed.

The push stage and the victim ranks cost cells. The RFC stores 49,152 data
bits (8 slots of 6 entries of 32 threads) at 25.0 cells a stored bit. It has
5 source read ports (issue lane 0 has no third-source port in the large
build), 2 write-queue read ports, and 8 writers per entry (4 write-back hits
and 4 late allocation writes). The held result register of the load-store
unit adds 1,024 flops and one bit per return tag, and the RFC's flush
acceptance reads the pending bits of the requested slot and the load-store
write-back port. The capture decision and the write-back source read only
flops, and no path runs from ``wb_lsu.ready`` to ``mrfwr_lsu``.

FP lanes
~~~~~~~~

``make lane-timing`` times the FP lane modules alone at 2,500 ps, slow corner,
one lane and an ideal clock. The slack is +616.7 ps for the FMA, +1,260.9 ps
for compare and convert, and +457.8 ps for the SFU.
