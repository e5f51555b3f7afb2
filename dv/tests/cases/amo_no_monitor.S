/* A global atomic against an L2 without an exclusive monitor */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  lw x6, 0(x5)
  li x7, 1
  amoadd.w x8, x7, (x6)
  sw x8, 4(x5)
  exit
