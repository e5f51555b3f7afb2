/* Warps demoted on every trip by a missed load, with integer and FP chains kept in the RFC */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x8, ID_NTID_X
  mul x9, x7, x8
  add x9, x9, x6
  slli x9, x9, 2
  lw x10, 0(x5)
  lw x11, 4(x5)
  lw x12, 8(x5)
  lw x13, 12(x5)
  add x10, x10, x9
  add x11, x11, x9
  li x14, 1
  mv x15, x9
  fcvt.s.w f0, x6
  fmv.w.x f1, x0

trip:
  lw x1, 0(x10)

  # chains that do not wait for the load
  add x14, x14, x15
  xor x15, x15, x14
  slli x2, x14, 3
  add x15, x15, x2
  sub x16, x15, x14
  srai x3, x16, 2
  add x14, x14, x3
  fadd.s f1, f1, f0
  fmul.s f2, f1, f0
  fsub.s f3, f2, f1

  # first use of the load demotes the warp on a miss
  add x14, x14, x1
  xor x15, x15, x1
  add x16, x16, x14
  fcvt.s.w f0, x1
  fadd.s f3, f3, f0
  mul x4, x15, x14
  add x15, x15, x4

  add x10, x10, x13
  addi x12, x12, -1
  bnez x12, trip

  sw x14, 0(x11)
  add x11, x11, x13
  sw x15, 0(x11)
  add x11, x11, x13
  sw x16, 0(x11)
  add x11, x11, x13
  fsw f3, 0(x11)
  exit
