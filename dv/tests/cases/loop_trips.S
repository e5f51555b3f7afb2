/* Per-lane trip counts 1 to 32 inside SSY/SYNC, and a register dead on one side of a branch */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_LANE
  addi x7, x6, 1
  li x8, 0
  li x9, 0
  ssy loop_done
loop:
  addi x9, x9, 1
  add x8, x8, x9
  blt x9, x7, loop
loop_done:
  sync

  li x12, 100
  andi x13, x6, 1
  ssy joined
  beqz x13, even
  dead x12, x0, x0, 0
  li x14, 5
  j joined
even:
  addi x14, x12, 1
joined:
  sync

  add x8, x8, x14
  lw x10, 0(x5)
  slli x11, x6, 2
  add x10, x10, x11
  sw x8, 0(x10)
  exit
