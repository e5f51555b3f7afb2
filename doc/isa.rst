Instruction set
===============

Every thread of Aboyne-SM is an RV32IMF hart. A warp of 32 threads executes
one instruction at a time under an active mask, and the SIMT extension
described here adds the control that a warp needs: divergence and
reconvergence, predication, barriers, exit, thread identity and last-use
hints. Kernels are assembled with the GNU RISC-V toolchain for
``-march=rv32imf -mabi=ilp32f``, and the extension is written with ``.insn``.

Base instructions
-----------------

All of RV32I, M and F are supported, with these exceptions and limits.

.. list-table::
   :header-rows: 1

   * - instruction or field
     - behaviour
   * - ECALL, EBREAK, FENCE.I, WFI, MRET and every SYSTEM encoding other than the CSR instructions below
     - illegal instruction
   * - CSRRW, CSRRS, CSRRC, CSRRWI, CSRRSI, CSRRCI
     - legal for ``fflags`` (0x001), ``frm`` (0x002) and ``fcsr`` (0x003) only, any other CSR number is illegal
   * - FENCE (any predecessor and successor sets, any ``fm``)
     - a full fence of the thread's memory accesses, see the memory model
   * - static rounding mode 5 or 6 in an F instruction
     - illegal instruction
   * - LR.W, SC.W and every AMO with a width other than W
     - illegal instruction
   * - AMOSWAP.W, AMOADD.W, AMOXOR.W, AMOAND.W, AMOOR.W, AMOMIN.W, AMOMAX.W, AMOMINU.W, AMOMAXU.W
     - supported on shared and global memory; the ``aq`` and ``rl`` bits are accepted and ignored, because every AMO is ordered as a FENCE would order it
   * - AMOCAS.W (Zacas, ``funct5`` = 00101)
     - supported on shared and global memory; ``rd`` is both the compare value and the destination
   * - any other opcode, any reserved ``funct`` value of a supported opcode
     - illegal instruction
   * - a register beyond the warp's allocation in any field that the instruction uses
     - illegal instruction

A warp is given ``NX`` integer registers (x0 to x(NX-1)) and ``NF`` FP
registers (f0 to f(NF-1)) by its kernel descriptor. Naming x(NX) or above, or
f(NF) or above, in a field that the instruction reads or writes is an illegal
instruction. x0 reads as zero and writes to it are discarded, as usual.

Floating point
--------------

FP arithmetic follows IEEE 754-2008 for binary32 with subnormal inputs and
outputs, all five rounding modes and all five exception flags, and produces
the RISC-V canonical NaN (0x7FC00000) whenever the result is a NaN.

Each thread has its own ``fcsr``: a 3-bit ``frm`` and a 5-bit ``fflags``
(NV, DZ, OF, UF, NX from bit 4 to bit 0). Both are zero when a warp is
launched. An instruction with the dynamic rounding mode (7) uses the ``frm``
of its own thread. ``frm`` is WARL, and a write of 5, 6 or 7 stores 0, so a
dynamic rounding mode is never reserved at execution. Flags raised by the
active lanes of an FP instruction are ORed into those lanes' ``fflags``. A
CSR instruction sees the flags of every older FP instruction of its warp and
none of a younger one.

The special-function operations below are in custom-1 (opcode 0101011) as
R-type instructions with ``funct3`` = 000 and ``rs2`` = 0. ``rd`` and ``rs1``
name FP registers. Any other ``funct3``, ``funct7`` or ``rs2`` is illegal.

.. list-table::
   :header-rows: 1

   * - mnemonic
     - funct7
     - result
   * - FRCP.S rd, rs1
     - 0000000
     - 1/x
   * - FRSQRT.S rd, rs1
     - 0000001
     - 1/sqrt(x)
   * - FLOG2.S rd, rs1
     - 0000010
     - log2(x)
   * - FEXP2.S rd, rs1
     - 0000011
     - 2 to the power x

A finite result is within 2 ulp of the exactly rounded value, the rounding
mode is ignored, and a result whose magnitude is below the smallest normal
number may be any value within 2 ulp of the exact value, zero included. The
special cases are exact.

.. list-table::
   :header-rows: 1

   * - operation
     - input
     - result and flags
   * - all
     - NaN
     - canonical NaN, NV if the input is a signalling NaN
   * - FRCP
     - +0 or -0
     - infinity of the same sign, DZ
   * - FRCP
     - +inf or -inf
     - zero of the same sign
   * - FRSQRT
     - +0 or -0
     - infinity of the same sign, DZ
   * - FRSQRT
     - below zero, -inf included
     - canonical NaN, NV
   * - FRSQRT
     - +inf
     - +0
   * - FLOG2
     - +0 or -0
     - -inf, DZ
   * - FLOG2
     - below zero, -inf included
     - canonical NaN, NV
   * - FLOG2
     - +inf, 1.0
     - +inf, +0 exactly
   * - FEXP2
     - -inf, +inf, 0
     - +0, +inf, 1.0 exactly
   * - FEXP2
     - above 128
     - +inf
   * - FEXP2
     - below -150
     - +0

The special-function operations raise no flag other than NV and DZ.

SIMT extension
--------------

The control instructions are in custom-0 (opcode 0001011). Fields not named
in the table must be zero, and ``funct3`` = 111 is reserved. Anything else is
an illegal instruction.

.. list-table::
   :header-rows: 1

   * - mnemonic
     - format, funct3
     - fields
     - assembler form
   * - SSY target
     - B, 000
     - ``rs1`` = ``rs2`` = 0, target = pc + B-immediate
     - ``.insn b 0x0b, 0, x0, x0, target``
   * - SYNC
     - I, 001
     - all zero
     - ``.insn i 0x0b, 1, x0, x0, 0``
   * - PRED rs1
     - I, 010
     - ``rs1`` an integer register
     - ``.insn i 0x0b, 2, x0, rs1, 0``
   * - BAR
     - I, 011
     - all zero
     - ``.insn i 0x0b, 3, x0, x0, 0``
   * - EXIT
     - I, 100
     - all zero
     - ``.insn i 0x0b, 4, x0, x0, 0``
   * - GETID rd, sel
     - I, 101
     - ``rd`` an integer register, ``rs1`` = 0, ``imm[11:4]`` = 0, ``imm[3:0]`` = sel, sel 15 reserved
     - ``.insn i 0x0b, 5, rd, x0, sel``
   * - DEAD ra, rb, rc
     - R, 110
     - ``rd``, ``rs1`` and ``rs2`` hold three register numbers; ``funct7[0]``, ``[1]`` and ``[2]`` mark the register in ``rd``, ``rs1`` and ``rs2`` as an FP register; ``funct7[6:3]`` = 0
     - ``.insn r 0x0b, 6, 0, x5, x6, x0``

GETID selectors:

.. list-table::
   :header-rows: 1

   * - sel
     - value
   * - 0, 1, 2
     - thread index in the CTA, x, y and z
   * - 3, 4, 5
     - CTA index in the grid, x, y and z
   * - 6, 7, 8
     - CTA size in threads, x, y and z
   * - 9, 10, 11
     - grid size in CTAs, x, y and z
   * - 12
     - warp number within the CTA
   * - 13
     - lane number within the warp, 0 to 31
   * - 14
     - the kernel argument pointer

Thread ``t`` of a CTA (``t`` = warp number x 32 + lane) has the index
x = t mod ntid.x, y = (t / ntid.x) mod ntid.y and z = t / (ntid.x x ntid.y).
The last warp of a CTA whose thread count is not a multiple of 32 starts with
only its lanes below the thread count active and live.

A DEAD field that names x0 and is not marked FP is unused. DEAD is a hint: it
never changes a register's value, so a kernel runs the same with every DEAD
removed, and a dead register may still be read. Its effect is that a value
held only in the register file cache is not written back to the main register
file for the lanes that were active at the DEAD, which is how writes are
saved. A register read after a DEAD without an intervening write reads an
undefined value in those lanes, and the reference model reports such a read
as an error in the program.

Divergence and reconvergence
----------------------------

Each warp has a reconvergence stack of 16 entries, a live mask of threads that
have not exited and an active mask of threads that execute the next
instruction. An entry holds a kind (reconvergence or divergence), a PC and a
mask.

.. list-table::
   :header-rows: 1

   * - instruction
     - effect
   * - SSY target
     - pushes a reconvergence entry with PC = target and the current active mask
   * - conditional branch, all active lanes agree
     - jumps or falls through with the whole active mask, no push
   * - forward conditional branch (target above the branch PC), lanes disagree
     - pushes a divergence entry with the fall-through PC and the not-taken lanes, and continues at the target with the taken lanes
   * - backward conditional branch (target at or below the branch PC), lanes disagree
     - pushes a divergence entry with the target PC and the taken lanes, and continues at the fall-through with the not-taken lanes
   * - JAL
     - jumps with the whole active mask
   * - JALR, all active lanes agree on the target
     - jumps with the whole active mask
   * - JALR, lanes disagree
     - the lanes whose target equals that of the lowest active lane jump and write ``rd``; the rest are pushed as a divergence entry with the PC of the JALR and write nothing, because they execute it again (``jalr x1, 0(x1)`` must still see the old x1)
   * - PRED rs1
     - the active mask becomes the active lanes whose ``rs1`` is non-zero; if none remain, the warp behaves as if it executed SYNC
   * - SYNC
     - pops the top entry; a divergence entry continues at its PC with its mask, a reconvergence entry restores its mask and continues at its PC + 4
   * - EXIT
     - clears the active lanes from the live mask, then pops as SYNC does; the warp ends when the live mask is empty
   * - BAR
     - waits until every live warp of the CTA has reached a BAR, then continues at PC + 4

A branch or jump whose target, for any lane that takes it, is not a multiple
of 4 is a misaligned fault of that instruction, reported with its PC and the
lowest such lane, and no lane's control flow changes. It is reported as
misaligned even when the branch would also overflow the stack. For a
divergent JALR only the jumping group is checked, because the other lanes
are checked when they execute it again.

Every popped mask is ANDed with the live mask, and an entry whose mask becomes
empty is popped in turn. A pop from an empty stack with live lanes left ends
the warp's execution of SYNC with the live mask as the active mask, at the
SYNC's PC + 4. A push onto a full stack is a stack-overflow fault, reported
with the lowest active lane. The reconvergence target of an SSY is the
address of its SYNC. Running the fall-through lanes first on a backward
branch keeps a loop with a different trip count per lane at constant stack
depth, because the lanes that leave the loop reach the SYNC and pop the entry
that holds the lanes still looping.

A barrier counts warps, not threads. It releases when the number of warps
waiting equals the number of live warps of the CTA, and a warp that ends
lowers that number, possibly releasing the barrier. A warp must reach BAR
with every live lane active. Under a partial active mask the barrier's
release and its memory ordering are undefined, because a warp whose lanes
arrive in two groups is counted twice.

Memory model
------------

An address below 0x0001_0000 is in the shared window. It is shared memory of
the thread's CTA and faults if its address (its first byte) is at or above
the CTA's shared size. An aligned access that passes this check stays within
the CTA's allocation, which is the shared size rounded up to 128 bytes. For
example, with a shared size of 6 a word load from address 4 is allowed. Every
other address is global and faults unless it is in the kernel's global window
[base, limit). A launch whose global base is below 0x0001_0000 is refused. An
access whose address is not a multiple of its size faults. A lane that is both
misaligned and outside its window is reported as misaligned. An instruction
whose lanes fault for different reasons is reported with the cause of its
lowest faulting lane. Shared memory is not cleared when a CTA starts, so a
shared load before any store of the CTA to that address returns an undefined
value. The load-store unit checks every active lane of a memory instruction
before any of them accesses memory, so a faulting instruction changes no
memory.

A bus error is the exception to this, because it arrives from the L2 after the
access has left the load-store unit. A load or atomic whose line is answered
with a bus error writes an undefined value to its destination in the lanes
that read that line (the design writes zero), the lane order of atomic return
values does not hold for those lanes, and an atomic's update may or may not be
in memory afterwards. The fault kills the warp's CTA, so none of its threads
goes on to use these values.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - one thread, any two accesses
     - program order
   * - lanes of one instruction on one address, stores
     - the highest lane's value is stored
   * - lanes of one instruction on one address, atomics
     - applied one after the other in lane order, lowest first, each lane getting the value before its own update
   * - two warps, accesses to one address without a barrier or atomics between them
     - the order is free; a load returns the initial value or any value stored to the address
   * - two warps, atomics on one address
     - each lane's update is applied exactly once, in an order that is free between warps
   * - any access before BAR and any access of the same CTA after it
     - the first is performed before the second
   * - FENCE
     - every older load, store and atomic of the warp is performed before any younger one, and after it the thread sees every global write acknowledged to the SM before the FENCE
   * - two kernels
     - every access of a kernel is performed before the next kernel starts
