/* Histogram of n values into 64 global bins with AMOADD */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_CTA_X
  getid x7, ID_NTID_X
  getid x8, ID_TID_X
  mul x6, x6, x7
  add x6, x6, x8
  lw x9, 0(x5)
  dead x7, x8, x0, 0
  ssy done
  bgeu x6, x9, skip
  lw x10, 4(x5)
  slli x11, x6, 2
  dead x6, x9, x0, 0
  add x10, x10, x11
  lw x12, 0(x10)
  andi x12, x12, 63
  slli x12, x12, 2
  lw x13, 8(x5)
  add x13, x13, x12
  li x14, 1
  amoadd.w x15, x14, (x13)
  dead x12, x13, x14, 0
  # the old count is stored per thread, so that each return value is observed
  lw x10, 12(x5)
  add x10, x10, x11
  sw x15, 0(x10)
  dead x5, x10, x11, 0
  dead x15, x0, x0, 0
  j done
skip:
  dead x5, x6, x9, 0
done:
  sync
  exit
