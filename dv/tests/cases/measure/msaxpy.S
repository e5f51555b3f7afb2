/* SAXPY out[i] = a * x[i] + y[i], one element per thread, the last CTA partly idle */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x1, ID_ARG
  getid x2, ID_CTA_X
  getid x3, ID_NTID_X
  getid x4, ID_TID_X
  mul x2, x2, x3
  add x2, x2, x4
  lw x5, 0(x1)
  dead x3, x4, x0, 0
  ssy done
  bgeu x2, x5, skip
  slli x2, x2, 2
  lw x6, 4(x1)
  add x6, x6, x2
  flw f0, 0(x6)
  lw x7, 8(x1)
  add x7, x7, x2
  flw f1, 0(x7)
  flw f2, 16(x1)
  dead x5, x6, x7, 0
  fmadd.s f3, f2, f0, f1
  dead f0, f1, f2, 7
  lw x8, 12(x1)
  add x8, x8, x2
  fsw f3, 0(x8)
  dead x1, x2, x8, 0
  dead f3, x0, x0, 1
  j done
skip:
  dead x1, x2, x5, 0
done:
  sync
  exit
