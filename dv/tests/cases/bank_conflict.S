/* Every lane on one shared-memory bank, and sources that share a register bank */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_LANE
  getid x7, ID_WARP
  slli x9, x7, 5
  add x9, x9, x6
  slli x10, x6, 7
  add x11, x9, x9
  sw x11, 0(x10)
  sh x9, 4(x10)
  sb x6, 6(x10)
  lw x12, 0(x10)
  lhu x13, 4(x10)
  lbu x14, 6(x10)
  amoadd.w x15, x9, (x10)
  lw x8, 0(x10)

  # x4, x8 and x12 sit in one register bank of the large build, x2 and x6 in one of the small
  addi x4, x9, 3
  add x4, x4, x8
  add x4, x4, x12
  add x2, x6, x13
  add x2, x2, x6
  add x2, x2, x14
  add x4, x4, x15
  add x4, x4, x2

  lw x1, 0(x5)
  slli x9, x9, 2
  add x1, x1, x9
  sw x4, 0(x1)
  exit
