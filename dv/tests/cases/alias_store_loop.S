/* A 64-instruction loop around one store, so that instances four iterations (256 issues) apart
   share a sequence number. Each phase of eight iterations starts with a load of a new blocker
   line and a store to it, which holds the L1's store queue for a read round trip, so the
   store's instances wait behind it. A third of the lanes branch around the store, a different
   third each iteration, so aliased instances differ in mask. Each iteration's address is global,
   shared, or shared in odd lanes and global in even ones, as two pattern words give. Argument
   words: phases, shared pattern, mixed pattern, trail, blocker lines, output. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_WARP
  getid x8, ID_LANE
  getid x3, ID_NTID_X
  lw x4, 0(x5)
  lw x14, 4(x5)
  lw x15, 8(x5)
  lw x17, 12(x5)
  lw x9, 16(x5)
  lw x10, 20(x5)

  # global trail of the warp: one line an iteration
  slli x11, x4, 3
  mul x11, x11, x7
  slli x11, x11, 7
  add x17, x17, x11
  slli x12, x8, 2
  add x17, x17, x12

  # blocker line of the warp, one per phase
  mul x11, x4, x7
  slli x11, x11, 7
  add x9, x9, x11
  add x9, x9, x12

  # shared slots of the thread: eight lines of the warp's 1 KB
  slli x22, x7, 10
  add x18, x22, x12
  li x21, 0x3ff
  sw x0, 0(x18)
  sw x0, 128(x18)
  sw x0, 256(x18)
  sw x0, 384(x18)
  sw x0, 512(x18)
  sw x0, 640(x18)
  sw x0, 768(x18)
  sw x0, 896(x18)

  # lane mask seed, odd lanes, stored value, chain seeds
  li x13, 3
  remu x11, x8, x13
  andi x16, x8, 1
  mv x20, x6
  addi x25, x6, 5
  li x26, 0x9e3779b1
  fcvt.s.w f1, x8
  li x13, 0x3f400000
  fmv.w.x f2, x13
  fmv.w.x f0, x0
  fmv.w.x f3, x0

phase:
  # The blocker store waits in the L1's store queue until the load's line is in, and every
  # younger store line of the SM waits behind it
  lw x24, 0(x9)
  sw x20, 0(x9)
  addi x9, x9, 128
  li x23, 8

loop:
  # lanes whose count is zero skip the store
  addi x11, x11, 1
  sltiu x12, x11, 3
  neg x12, x12
  and x11, x11, x12

  # address space of each lane
  andi x12, x14, 1
  andi x13, x15, 1
  and x13, x13, x16
  or x12, x12, x13
  neg x12, x12
  xor x13, x17, x18
  and x13, x13, x12
  xor x19, x17, x13

  ssy join
  beqz x11, join
  .globl alias_store
alias_store:
  sw x20, 0(x19)
join:
  sync

  # chains that read none of it
  .rept 8
  fmadd.s f0, f1, f2, f0
  xor x25, x25, x26
  fmadd.s f3, f2, f1, f3
  add x26, x26, x25
  .endr

  # next iteration
  fmadd.s f0, f1, f2, f0
  srli x12, x14, 1
  slli x13, x14, 31
  or x14, x12, x13
  srli x12, x15, 1
  slli x13, x15, 31
  or x15, x12, x13
  fmadd.s f3, f2, f1, f3
  addi x17, x17, 128
  addi x18, x18, 128
  and x18, x18, x21
  or x18, x18, x22
  addi x20, x20, 64
  addi x23, x23, -1
  bnez x23, loop

  add x27, x27, x24
  addi x4, x4, -1
  bnez x4, phase

  # shared slots, chains and blocker words, one word of each thread a line
  slli x12, x6, 2
  add x10, x10, x12
  slli x3, x3, 2
  slli x12, x8, 2
  add x18, x22, x12
  lw x12, 0(x18)
  sw x12, 0(x10)
  add x10, x10, x3
  lw x12, 128(x18)
  sw x12, 0(x10)
  add x10, x10, x3
  lw x12, 256(x18)
  sw x12, 0(x10)
  add x10, x10, x3
  lw x12, 384(x18)
  sw x12, 0(x10)
  add x10, x10, x3
  lw x12, 512(x18)
  sw x12, 0(x10)
  add x10, x10, x3
  lw x12, 640(x18)
  sw x12, 0(x10)
  add x10, x10, x3
  lw x12, 768(x18)
  sw x12, 0(x10)
  add x10, x10, x3
  lw x12, 896(x18)
  sw x12, 0(x10)
  add x10, x10, x3
  fsw f0, 0(x10)
  add x10, x10, x3
  fsw f3, 0(x10)
  add x10, x10, x3
  sw x25, 0(x10)
  add x10, x10, x3
  sw x26, 0(x10)
  add x10, x10, x3
  sw x27, 0(x10)
  exit
