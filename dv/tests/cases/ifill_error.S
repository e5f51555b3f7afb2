/* The entry line holds no load, so the second L2 read is the instruction fill of the next line */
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
  slli x6, x6, 2
  li x9, 0
  .rept 24
  addi x9, x9, 3
  .endr

  # second line
  lw x10, 0(x5)
  add x10, x10, x6
  sw x9, 0(x10)
  exit
