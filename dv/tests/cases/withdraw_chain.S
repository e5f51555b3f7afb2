/* Twelve dependent adds rotating over x14, x15 and x16, then one store a thread */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_TID_X
  li x14, 0x2468ace1

  # dependent chain
  .rept 4
  add x15, x14, x5
  add x16, x15, x14
  add x14, x16, x15
  .endr

  # own word of the output
  slli x6, x5, 2
  lui x7, 0x10110
  add x6, x6, x7
  sw x14, 0(x6)
  exit
