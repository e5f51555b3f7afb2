/* Every warp loads a word a thread from a global line of its own that the L2 answers slowly, and
   runs a loop of shared loads and integer folds that never reads the result, so it issues well
   over 128 instructions while the load is in flight. Five rounds, an AMOADD in the first.
   Argument words: lines (512 bytes a round), output (64 bytes a thread). */
#include "simt.inc"

/* One round after its global access: 30 + 8 x warp trips of 10 instructions that do not read
   x20, then the read of x20 */
.macro run_ahead_loop
  li x21, 0
1:
  lw x23, 0(x10)
  lw x26, 0(x10)
  lw x27, 0(x10)
  lw x28, 0(x10)
  add x24, x24, x23
  xor x29, x29, x26
  xor x24, x24, x27
  add x29, x29, x28
  addi x21, x21, 1
  blt x21, x22, 1b
  add x25, x25, x20
  addi x13, x13, 512
.endm

  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_LANE
  lw x11, 0(x5)
  lw x12, 4(x5)

  # own shared word, warp x 128 + lane x 4
  slli x10, x6, 2
  sw x7, 0(x10)

  # own word of the warp's line, trips of the warp
  add x13, x11, x10
  srli x8, x6, 5
  slli x22, x8, 3
  addi x22, x22, 30
  addi x14, x6, 1
  li x24, 0
  li x25, 0
  li x29, 0

  # rounds
  amoadd.w x20, x14, (x13)
  run_ahead_loop
  .rept 4
  lw x20, 0(x13)
  run_ahead_loop
  .endr

  # registers
  slli x15, x6, 6
  add x12, x12, x15
  sw x13, 0(x12)
  sw x20, 4(x12)
  sw x21, 8(x12)
  sw x22, 12(x12)
  sw x23, 16(x12)
  sw x24, 20(x12)
  sw x25, 24(x12)
  sw x26, 28(x12)
  sw x27, 32(x12)
  sw x28, 36(x12)
  sw x29, 40(x12)
  exit
