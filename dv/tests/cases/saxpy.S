/* out[i] = a * x[i] + y[i] for i below n */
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
  slli x10, x6, 2
  dead x6, x9, x0, 0
  lw x11, 4(x5)
  add x11, x11, x10
  flw f0, 0(x11)
  lw x12, 8(x5)
  add x12, x12, x10
  flw f1, 0(x12)
  flw f2, 16(x5)
  dead x11, x12, x0, 0
  fmadd.s f3, f2, f0, f1
  dead f0, f1, f2, 7
  lw x13, 12(x5)
  add x13, x13, x10
  fsw f3, 0(x13)
  dead x5, x10, x13, 0
  dead f3, x0, x0, 1
  j done
skip:
  dead x5, x6, x9, 0
done:
  sync
  exit
