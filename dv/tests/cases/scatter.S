/* Every thread stores to a line of its own, so each store takes 32 lines */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x8, ID_NTID_X
  mul x7, x7, x8
  add x6, x6, x7
  lw x9, 0(x5)
  slli x10, x6, 7
  add x9, x9, x10
  li x11, 12
loop:
  add x12, x6, x11
  sw x12, 0(x9)
  addi x9, x9, 4
  addi x11, x11, -1
  bnez x11, loop
  exit
