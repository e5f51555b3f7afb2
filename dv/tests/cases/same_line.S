/* Load miss, store to the same line, then a load of the stored word */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_LANE
  slli x6, x6, 2
  lw x7, 0(x5)
  add x7, x7, x6
  lw x8, 0(x7)
  li x9, 0x5a5a0000
  xor x9, x9, x8
  sw x9, 0(x7)
  lw x10, 0(x7)
  lw x11, 4(x5)
  add x11, x11, x6
  sw x8, 0(x11)
  sw x10, 128(x11)
  exit
