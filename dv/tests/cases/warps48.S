/* One CTA of 32 x 48 threads: each thread writes 3t + 1 through 20 registers */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_TID_Y
  getid x8, ID_NTID_X
  mul x9, x7, x8
  add x9, x9, x6
  slli x10, x9, 1
  add x10, x10, x9
  addi x10, x10, 1
  fcvt.s.w f0, x10
  fcvt.s.w f1, x9
  fsub.s f2, f0, f1
  fsub.s f3, f2, f1
  fcvt.w.s x11, f3
  lw x12, 0(x5)
  slli x13, x9, 2
  add x12, x12, x13
  sw x10, 0(x12)
  lw x14, 4(x5)
  add x14, x14, x13
  sw x11, 0(x14)
  exit
