/* Loads to x0 whose threads share one line, then thread indices read again */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x8, ID_NTID_X
  mul x7, x7, x8
  add x7, x7, x6
  andi x9, x6, 31
  slli x9, x9, 2
  lw x10, 0(x5)
  add x10, x10, x9
  lw x0, 0(x10)
  lw x0, 0(x10)
  flw f1, 0(x10)
  lw x11, 0(x10)

  # the hidden index register must be unchanged by the loads
  getid x6, ID_TID_X
  getid x8, ID_CTA_X
  getid x12, ID_NTID_X
  mul x8, x8, x12
  add x8, x8, x6
  slli x8, x8, 2
  lw x13, 4(x5)
  add x13, x13, x8
  sw x7, 0(x13)
  lw x14, 8(x5)
  add x14, x14, x8
  fsw f1, 0(x14)
  add x11, x11, x7
  lw x15, 12(x5)
  add x15, x15, x8
  sw x11, 0(x15)
  dead x5, x6, x7, 0
  dead x8, x9, x10, 0
  dead x11, x12, x13, 0
  exit
