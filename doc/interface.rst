Interface
=========

Aboyne-SM is seen from outside through one clock, one synchronous reset, an
AXI4 master toward the L2, an AXI4-Lite slave for the host and one interrupt
line. The host stages a kernel descriptor in registers, launches it, and gets
an interrupt when it is done or when something went wrong. Meanwhile the SM
fetches instructions and moves data through the AXI4 master, one 128-byte
line per transfer.

Both builds have the same ports and registers. Where a value differs, the
table gives both.

.. list-table:: Build parameters visible at the ports
   :header-rows: 1

   * - parameter
     - large
     - small
   * - lanes (``LANES``)
     - 32
     - 16
   * - warp slots (``WARPS``)
     - 48
     - 16
   * - CTA slots (``CTAS``)
     - 16
     - 8
   * - issue width
     - 2
     - 1
   * - default active limit
     - 8
     - 4
   * - shared memory (``SMEM_BYTES``)
     - 65,536
     - 16,384
   * - MRF banks seen by the carve-out (``MRF_BANKS``)
     - 4
     - 2
   * - rows per warp register (``BEATS``)
     - 1
     - 2
   * - MSHRs, and so reads outstanding on AXI
     - 64
     - 16

Ports
-----

Every port is sampled or driven on the rising edge of ``clk``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - the single clock, 2,500 ps in the reference flow
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - AW handshake
   * - ``m_axi_awid``
     - out
     - 6
     - always 0 (stores) or the MSHR number of an exclusive pair
   * - ``m_axi_awaddr``
     - out
     - 32
     - line address, 128-byte aligned
   * - ``m_axi_awlen``
     - out
     - 8
     - always 3
   * - ``m_axi_awsize``
     - out
     - 3
     - always 5 (32 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - always INCR (1)
   * - ``m_axi_awlock``
     - out
     - 1
     - high for the write of an exclusive pair
   * - ``m_axi_awcache``
     - out
     - 4
     - always 0011
   * - ``m_axi_awprot``
     - out
     - 3
     - always 000
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - W handshake
   * - ``m_axi_wdata``
     - out
     - 256
     - write data
   * - ``m_axi_wstrb``
     - out
     - 32
     - byte strobes, set only for the bytes written
   * - ``m_axi_wlast``
     - out
     - 1
     - high on the fourth beat
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - B handshake
   * - ``m_axi_bid``
     - in
     - 6
     - ID of the write being answered
   * - ``m_axi_bresp``
     - in
     - 2
     - write response
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     - AR handshake
   * - ``m_axi_arid``
     - out
     - 6
     - the MSHR number
   * - ``m_axi_araddr``
     - out
     - 32
     - line address, 128-byte aligned
   * - ``m_axi_arlen``
     - out
     - 8
     - always 3
   * - ``m_axi_arsize``
     - out
     - 3
     - always 5
   * - ``m_axi_arburst``
     - out
     - 2
     - always INCR (1)
   * - ``m_axi_arlock``
     - out
     - 1
     - high for the read of an exclusive pair
   * - ``m_axi_arcache``
     - out
     - 4
     - always 0011
   * - ``m_axi_arprot``
     - out
     - 3
     - always 000
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1, 1
     - R handshake
   * - ``m_axi_rid``
     - in
     - 6
     - ID of the read being answered
   * - ``m_axi_rdata``
     - in
     - 256
     - read data
   * - ``m_axi_rresp``
     - in
     - 2
     - read response
   * - ``m_axi_rlast``
     - in
     - 1
     - last beat of a read
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1, 1
     - AW handshake of the host port
   * - ``s_axil_awaddr``
     - in
     - 12
     - register byte address, bits 1:0 ignored
   * - ``s_axil_awprot``
     - in
     - 3
     - ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1, 1
     - W handshake of the host port
   * - ``s_axil_wdata``
     - in
     - 32
     - write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - must be 1111, see below
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1, 1
     - B handshake of the host port
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY (00) or SLVERR (10)
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1, 1
     - AR handshake of the host port
   * - ``s_axil_araddr``
     - in
     - 12
     - register byte address, bits 1:0 ignored
   * - ``s_axil_arprot``
     - in
     - 3
     - ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1, 1
     - R handshake of the host port
   * - ``s_axil_rdata``
     - out
     - 32
     - read data, zero with SLVERR
   * - ``s_axil_rresp``
     - out
     - 2
     - OKAY (00) or SLVERR (10)
   * - ``irq``
     - out
     - 1
     - level interrupt

Host port
---------

The slave handles one write and one read at a time, and the two are
independent of each other. ``s_axil_awready`` and ``s_axil_wready`` are
raised together, in a cycle in which both ``s_axil_awvalid`` and
``s_axil_wvalid`` are high, so a host may present the address and the data in
either order. The write takes effect in the cycle after the handshake, and
its response follows one cycle later. A launch takes three cycles more for
its check, but a K_LAUNCH write refused for its strobes is answered like any
other write. ``s_axil_arready`` is high whenever no read is in progress, and
the read data is taken in the cycle after the handshake, so a read returns
the register as it was then. The slave never accepts a second transfer on a
channel before the host has taken the response of the first.

A write answers SLVERR, and changes nothing, in these cases:

- the address is not in the map below
- the register is read-only
- ``s_axil_wstrb`` is not 1111
- the register refuses the value or the moment (ACTIVE_LIMIT, CONFIG and K_LAUNCH, described below)

A read answers SLVERR with zero data when the address is not in the map, and
for the DBG_DATA, DBG_PC, DBG_ACTIVE and DBG_LIVE registers while the SM is
not halted. Register bits not listed read as zero and ignore writes.

Register map
------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ID
     - RO
     - 0x4142_5931
     - identification ("ABY1")
   * - 0x004
     - BUILD
     - RO
     - 0x0210_3020 (large), 0x0108_1010 (small)
     - build shape
   * - 0x008
     - CTRL
     - RW
     - 0
     - debug halt request
   * - 0x00C
     - STATUS
     - RO
     - 0
     - halted, busy, queue occupancy, residency
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - interrupt sources
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - interrupt enables
   * - 0x018
     - ACTIVE_LIMIT
     - RW
     - 8 (large), 4 (small)
     - size of the scheduler's active pool
   * - 0x01C
     - CONFIG
     - RW
     - 0
     - RFC bypass
   * - 0x040 to 0x06C
     - K_PC to K_GLOB_LIMIT
     - RW
     - 0
     - staged kernel descriptor
   * - 0x070
     - K_LAUNCH
     - WO
     - (reads 0)
     - launch the staged descriptor
   * - 0x074
     - K_LAUNCH_STATUS
     - RO
     - 0
     - outcome of the last launch
   * - 0x078
     - K_DONE
     - RO
     - 0
     - last kernel completion
   * - 0x080
     - FAULT_CAUSE
     - RW
     - 0
     - cause of the recorded fault, a write clears the record
   * - 0x084
     - FAULT_PC
     - RO
     - 0
     - PC of the recorded fault
   * - 0x088
     - FAULT_WHERE
     - RO
     - 0
     - lane, warp, CTA and kernel of the recorded fault
   * - 0x08C
     - FAULT_COUNT
     - RO
     - 0
     - faults after the recorded one
   * - 0x0C0
     - DBG_SEL
     - RW
     - 0
     - warp, register and lane for debug reads
   * - 0x0C4
     - DBG_DATA
     - RO, halted only
     - 
     - the selected register of the selected lane
   * - 0x0C8
     - DBG_PC
     - RO, halted only
     - 
     - PC of the selected warp
   * - 0x0CC
     - DBG_ACTIVE
     - RO, halted only
     - 
     - active mask of the selected warp
   * - 0x0D0
     - DBG_LIVE
     - RO, halted only
     - 
     - live mask of the selected warp
   * - 0x100 + 8n
     - CNT_LO(n)
     - RO
     - 0
     - low word of counter n, n = 0 to 13
   * - 0x104 + 8n
     - CNT_HI(n)
     - RO
     - 0
     - high word of counter n as captured by the last CNT_LO(n) read

Every other offset is unmapped.

Fields
~~~~~~

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - meaning
   * - BUILD
     - 7:0, 15:8, 23:16, 27:24
     - LANES, WARPS, CTAS, ISSUE
     - the build parameters above
   * - CTRL
     - 0
     - HALT
     - 1 requests a debug halt, 0 resumes
   * - STATUS
     - 0
     - HALTED
     - the SM has drained after a halt request
   * - STATUS
     - 1
     - BUSY
     - a kernel is queued or running
   * - STATUS
     - 4:2
     - QUEUED
     - kernel queue entries in use, 0 to 4, the running kernel included
   * - STATUS
     - 5
     - RESIDENT
     - at least one CTA holds a CTA slot
   * - IRQ_STATUS, IRQ_ENABLE
     - 0
     - KERNEL_DONE
     - a kernel completed
   * - IRQ_STATUS, IRQ_ENABLE
     - 1
     - FAULT
     - a fault was reported
   * - IRQ_STATUS, IRQ_ENABLE
     - 2
     - HALTED
     - STATUS.HALTED rose
   * - IRQ_STATUS, IRQ_ENABLE
     - 3
     - LAUNCH_ERROR
     - a launch was refused
   * - ACTIVE_LIMIT
     - 5:0 (large), 4:0 (small)
     - LIMIT
     - 2 to ``WARPS``
   * - CONFIG
     - 0
     - RFC_BYPASS
     - every warp reads and writes the MRF only
   * - K_PC, K_ARG
     - 31:0
     -
     - entry PC, kernel argument pointer (GETID selector 14)
   * - K_GRID_X, K_GRID_Y, K_GRID_Z
     - 15:0
     -
     - grid size in CTAs
   * - K_CTA_X, K_CTA_Y
     - 10:0
     -
     - CTA size in threads
   * - K_CTA_Z
     - 6:0
     -
     - CTA size in threads
   * - K_REGS
     - 5:0, 13:8
     - NX, NF
     - integer and FP registers per thread
   * - K_SMEM
     - 16:0
     -
     - shared memory per CTA in bytes
   * - K_GLOB_BASE, K_GLOB_LIMIT
     - 31:0
     -
     - global window [base, limit)
   * - K_LAUNCH_STATUS
     - 3:0
     - RESULT
     - 0 OK, 1 QUEUE_FULL, 2 ZERO_DIM, 3 REGS, 4 THREADS, 5 SMEM, 6 WINDOW
   * - K_LAUNCH_STATUS
     - 7:4
     - ID
     - kernel id given to an accepted launch, 0 after a refusal
   * - K_DONE
     - 15:0
     - COUNT
     - kernels completed since reset, wrapping
   * - K_DONE
     - 16
     - FAULTED
     - the last completed kernel had a fault
   * - K_DONE
     - 23:20
     - ID
     - kernel id of the last completed kernel
   * - FAULT_CAUSE
     - 3:0
     - CAUSE
     - 0 none, 1 illegal instruction, 2 misaligned, 3 out of window, 4 stack overflow, 5 bus error
   * - FAULT_WHERE
     - 4:0
     - LANE
     - lowest faulting lane
   * - FAULT_WHERE
     - 13:8
     - WARP
     - warp slot (bits 11:8 in the small build)
   * - FAULT_WHERE
     - 19:16
     - CTA
     - CTA slot of the warp (bits 18:16 in the small build)
   * - FAULT_WHERE
     - 27:24
     - KERNEL
     - id of the kernel running at the fault
   * - FAULT_WHERE
     - 31
     - WARP_VALID
     - the fault belongs to a warp (WARP, CTA, LANE and FAULT_PC are zero when it is low)
   * - FAULT_COUNT
     - 31:0
     -
     - faults reported after the recorded one, saturating
   * - DBG_SEL
     - 5:0 (large), 3:0 (small)
     - WARP
     - warp slot
   * - DBG_SEL
     - 13:8
     - REG
     - warp register number (as in the microarchitecture's register numbering)
   * - DBG_SEL
     - 20:16
     - LANE
     - thread within the warp

Kernel ids are four bits and count accepted launches from zero after reset,
wrapping at 16.

The counters are numbered as follows: 0 MRF reads, 1 MRF writes, 2 RFC read
hits, 3 RFC read misses, 4 elided writes, 5 bank conflicts, 6 issue slots
used, 7 issue slots idle, 8 demotions, 9 L1 hits, 10 L1 misses, 11 cycles,
12 shared-memory replays and 13 FMA issues.
Every counter is 64 bits, counts from reset and cannot be written. The cycle
counter counts every clock cycle after reset. A read of CNT_LO(n) returns the
low word and captures the high word of the same counter, which a later read
of CNT_HI(n) returns, so reading low then high gives a consistent 64-bit
value. Each counter has its own captured high word.

.. list-table::
   :header-rows: 1

   * - counter
     - counts
   * - MRF reads, MRF writes
     - warp registers read from or written to the banks, one per operand or result (both beats of a small-build register count once); a read of an unwritten register is not an MRF read
   * - RFC read hits, misses
     - enabled source operands of instructions leaving R, by whether they hit the RFC. The enabled sources are the register fields other than x0 that the instruction reads (three for AMOCAS, none for DEAD), and the hidden register for GETID of a thread index (selectors 0 to 2).
   * - elided writes
     - RFC entries dropped without a write-back because a DEAD hint has left none of their threads live
   * - bank conflicts
     - losing bank requests, once per request per cycle. Warp register n (in the microarchitecture's register numbering) of warp slot w is in logical bank (w + n) mod ``MRF_BANKS``.
   * - issue slots used, idle
     - instructions issued, and the issue width less those, every cycle
   * - L1 hits, misses
     - load and store line requests by whether the line is present in the L1, and every atomic line request as a miss (an exclusive retry is no new request)
   * - shared-memory replays
     - shared-memory passes beyond the first of each warp access
   * - FMA issues
     - FMADD.S, FMSUB.S, FNMSUB.S and FNMADD.S warp instructions issued

Counter 12 counts shared-memory passes beyond the first. Shared memory has 32
banks in the large build and 16 in the small build, and the word at byte
address a is in bank (a / 4) mod the bank count. Each pass serves, in every
bank, the word of the lowest pending thread and every other pending thread on
that word (one thread per bank for an atomic), over all 32 threads of the
warp in both builds. A warp access whose shared threads take k passes adds
k - 1, so an access with no bank conflict adds nothing in the large build.
Bank conflicts of the register file are counted separately by counter 5. In
the small build a shared access that touches more than 16 distinct words
therefore takes at least two passes and adds at least one.

Counter 13 counts the warp instructions FMADD.S, FMSUB.S, FNMSUB.S and
FNMADD.S that the scheduler issues, one for each in the cycle the register
path accepts it from the scheduler. FADD.S, FMUL.S and the other FP
instructions are not counted, although they use the same lanes, and an FMA
is counted even when its CTA is killed before it completes. At most one FP instruction issues
a cycle, so counter 13 is also the number of cycles in which an FMA issued,
and counter 13 divided by counter 11 over a kernel gives its FMA issue rate.

A warp may issue up to two integer, FP or divide instructions behind a memory
instruction whose address check has not returned. When that check faults,
those instructions are discarded and never write a register, but they have
already been counted, and how many issued depends on timing. So for each
faulting memory instruction, counters 6 and 13 may include up to two
instructions of its warp past the fault, and counters 2 and 3 their source
operands (at most six). For example, a faulting LW followed by six
independent FMADD.S adds zero, one or two to counter 13.

The other warps of a killed CTA stop issuing within two cycles of the kill,
because the scheduler picks from ready bits registered in the cycle before
and the pick reaches the register path a cycle later. So each warp of the
killed CTA may issue up to two more instructions after the kill, which are
discarded like the ones above and are counted in counters 6 and 13, with
their source operands in counters 2 and 3.

Launching a kernel
------------------

The host writes the descriptor into K_PC to K_GLOB_LIMIT and then writes any
value to K_LAUNCH. The staging registers keep their values, so a second
launch of the same kernel only needs the K_LAUNCH write. The write response
comes once the descriptor has been checked. It is OKAY when the descriptor was
queued and SLVERR when it was refused, and K_LAUNCH_STATUS then holds the
result. A refusal also sets IRQ_STATUS.LAUNCH_ERROR. A refused descriptor is
never queued.

The checks are made in the order of the table, and the first that fails
gives the result. Here R = NX + NF is the register count of a warp, the
rows per warp are ceil(R / ``MRF_BANKS``) x ``BEATS``, and the usable warp
slots are min(``WARPS``, floor(256 / rows per warp)).

.. list-table::
   :header-rows: 1

   * - result
     - refused when
   * - QUEUE_FULL
     - four kernels are queued or running
   * - ZERO_DIM
     - any grid or CTA dimension is zero
   * - REGS
     - NX is 0 or above 32, or NF is above 32
   * - THREADS
     - K_CTA_X or K_CTA_Y is above 1024, K_CTA_Z is above 64, or the CTA needs more warps (threads / 32, rounded up) than the usable warp slots
   * - SMEM
     - K_SMEM is above ``SMEM_BYTES``
   * - WINDOW
     - K_GLOB_BASE is below 0x0001_0000, K_GLOB_LIMIT is not above K_GLOB_BASE, or K_PC is not a multiple of 4

As an example, a kernel with NX = 32 and NF = 32 takes 16 rows per warp in
the large build, so 16 warp slots are usable and a CTA may have up to 512
threads. In the small build the same kernel takes 64 rows and a CTA may have
up to 128 threads. With NX = 20 and NF = 0 the large build gives 5 rows per
warp and all 48 slots, so a CTA of 1,536 threads fits.

Kernels run one at a time in launch order. A kernel starts when the one before
it is done, and at that point the caches are invalidated and the MRF and
shared memory are divided for it. Warp slot s gets the rows from
s x (rows per warp), and slots past the usable count stay idle. Each CTA slot
gets K_SMEM rounded up to a multiple of 128 bytes, and only
min(``CTAS``, ``SMEM_BYTES`` / rounded size) CTA slots are used (all of them
when K_SMEM is zero). CTAs start in grid order, x fastest, then y, then z,
whenever a CTA slot and enough warp slots are free. While CTRL.HALT is set,
no new CTA starts.

A kernel is done when all of its CTAs have ended and every global write it
made has been acknowledged on B. Its queue entry is then freed, K_DONE is
updated and IRQ_STATUS.KERNEL_DONE is set.

Every warp starts with the hidden register holding its threads' indices, and
with lanes below the CTA's thread count active and live. Thread t of a CTA
(t = warp number x 32 + lane) has the index given in the instruction set's
description of GETID.

Faults
------

A fault is reported by the unit that detects it with a cause, PC, lowest
faulting lane and, in most cases, the warp. A bus error of a store or an
instruction fill names no warp (WARP_VALID low) and kills no CTA. One of a
load or atomic names its warp. When no fault is recorded (FAULT_CAUSE is
zero), the fault is recorded in FAULT_CAUSE, FAULT_PC and FAULT_WHERE
together with the id of the running kernel. Any later fault only increments
FAULT_COUNT. Every line response with a bus error is a fault of its own, so a
warp with several failing lines in flight reports one fault for each line,
and the one recorded can be any of them. Every fault sets IRQ_STATUS.FAULT
and marks the running kernel as faulted. A fault with a warp kills that
warp's CTA: all of its warps stop, and their slots are freed when
every one of them has drained. A CTA that is killed while its warps are still
being launched gets no further warps. The kernel goes on with its other CTAs
and completes with K_DONE.FAULTED set.

A write of any value to FAULT_CAUSE clears the record and FAULT_COUNT.

Debug
-----

Writing 1 to CTRL.HALT asks the SM to stop fetch and issue and drain. When it
has drained, STATUS.HALTED is set and IRQ_STATUS.HALTED with it. While halted,
DBG_PC, DBG_ACTIVE and DBG_LIVE return the state of the warp selected in
DBG_SEL, and a read of DBG_DATA reads the selected register of the selected
lane from the MRF. Its response waits for the MRF, usually a few cycles.
For a warp whose CTA has been killed, DBG_PC, DBG_ACTIVE and DBG_LIVE are
undefined until its slot is freed, and DBG_DATA returns a value that the
selected register has held. Writing 0 to CTRL.HALT resumes the SM where it
stopped.

Interrupt
---------

``irq`` is high in every cycle in which a bit is set in both IRQ_STATUS and
IRQ_ENABLE. Each IRQ_STATUS bit is set by its event and cleared by writing 1
to it. Enabling a bit that is already set raises ``irq`` at once.

Simultaneous requests
---------------------

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - K_LAUNCH while four kernels are queued or running
     - refused with QUEUE_FULL if the queue is still full when the check ends, three cycles after the write takes effect. An entry freed before then is used.
   * - ACTIVE_LIMIT or CONFIG write while STATUS.RESIDENT is set
     - SLVERR, the register keeps its value
   * - ACTIVE_LIMIT or CONFIG write in the cycle a CTA starts
     - the write is accepted and the new value applies to that CTA, because its warps launch later
   * - ACTIVE_LIMIT write whose 32-bit value is outside 2 to ``WARPS``
     - SLVERR, the register keeps its value
   * - an interrupt event and a W1C write of the same bit in one cycle
     - the bit stays set
   * - a fault and a FAULT_CAUSE write in one cycle
     - the record is cleared and the fault is recorded in it
   * - two or more faults in one cycle
     - the record takes the scheduler's fault first, then SIMT control's, the load-store unit's and the L1's, and counts the others. Every CTA among them is killed.
   * - a fault of a warp whose CTA is already killed
     - counted, no second kill
   * - DBG read while not halted
     - SLVERR with zero data
   * - CTRL.HALT cleared while a DBG_DATA read waits
     - the read completes with the MRF's answer
   * - CNT_LO read while the counter counts
     - the low word and captured high word are those of one cycle
   * - a read and a write of one register handshaken in the same cycle
     - the read returns the value from before the write
   * - K_LAUNCH while a kernel runs
     - queued behind it, started when it is done
   * - reset during any transfer
     - the transfer is abandoned without a response

Reset
-----

``rst_n`` resets the whole SM synchronously. While it is low, no AXI4-Lite
transfer is accepted or answered (every ready and valid output of the slave is
low), and no AXI4 transfer is started or accepted. At the first rising edge
with ``rst_n`` high the SM is idle: the kernel queue is empty, the caches and
MSHRs are invalid, every register holds its reset value and the counters are
zero. A transfer presented in that first cycle is accepted. The L2 must be
reset with the SM, since reads outstanding at the reset are never taken.

AXI4 master
-----------

Every transfer moves one 128-byte line as four beats of 256 bits (INCR, length
3, size 5) at a line-aligned address. Reads are L1 data misses, instruction
fills and the reads of atomics. Writes are stores and the writes of atomics.

.. list-table::
   :header-rows: 1

   * - property
     - rule
   * - read IDs
     - ARID is the number of the MSHR that holds the miss, so no two outstanding reads share an ID
   * - write IDs
     - every store uses AWID 0, so B responses return in issue order
   * - reads outstanding
     - at most 64 in the large build and 16 in the small build
   * - read data
     - R beats of different IDs may interleave, and beats of one ID arrive in order
   * - write strobes
     - set only on the bytes the line's lanes write
   * - ordering
     - a read of a line is not issued while an older write to that line is unacknowledged, and a write of a line is not issued while an older read of that line is outstanding
   * - exclusive pair
     - a global atomic reads the line with ARLOCK and writes it back with AWLOCK, the read's ID, address, size and length, and strobes on every word that an atomic lane applied to
   * - EXOKAY to the exclusive write
     - the atomic is done
   * - OKAY to the exclusive write
     - the sequence is retried from the exclusive read
   * - OKAY to the exclusive read
     - the slave has no monitor, so this is a bus error and the line is invalidated in the L1
   * - SLVERR or DECERR on any response
     - a bus error, reported as a fault
   * - FENCE
     - waits until every older write of the SM is acknowledged
