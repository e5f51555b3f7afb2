/* Loads to x0 and an FLW into a live register, all hitting in the L1, each round followed by
   every GETID index, which reads the warp's hidden register. Argument words: input line,
   output (8 bytes a thread). */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_LANE
  slli x8, x6, 2
  lw x7, 0(x5)
  add x7, x7, x8
  lw x9, 0(x7)
  fmv.w.x f0, x9
  addi x10, x9, 3
  li x13, 0
  li x11, 8

round:
  lw x0, 0(x7)
  lbu x0, 3(x7)
  lw x0, 4(x5)
  flw f0, 0(x7)
  fmv.x.w x12, f0
  add x10, x10, x12
  fadd.s f1, f1, f0

  # every index, each shifted by its selector
  .irp sel, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14
  getid x12, \sel
  slli x12, x12, \sel
  xor x13, x13, x12
  .endr
  add x13, x13, x10

  addi x11, x11, -1
  bnez x11, round

  # output slot from the CTA, the warp and the lane
  getid x11, 4
  getid x12, 9
  mul x11, x11, x12
  getid x12, 3
  add x11, x11, x12
  slli x11, x11, 2
  getid x12, ID_WARP
  add x11, x11, x12
  slli x11, x11, 5
  add x11, x11, x6
  slli x11, x11, 3
  lw x12, 4(x5)
  add x11, x11, x12
  sw x13, 0(x11)
  fmv.x.w x12, f1
  xor x12, x12, x10
  sw x12, 4(x11)
  exit
