/* Full-warp loads four bytes past a line, so that thread 31 alone sits on
   the next line, which in the small build holds a thread of the second beat
   only. Every warp reads the same two lines on every trip. Argument words:
   input (4 KB and a line a warp), output, trips. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_LANE
  getid x7, ID_TID_X
  srli x7, x7, 5
  slli x11, x7, 7
  slli x7, x7, 12
  add x7, x7, x11
  lw x4, 0(x5)
  add x4, x4, x7
  slli x7, x6, 2
  add x4, x4, x7
  li x9, 0
  lw x2, 8(x5)

trip:
  lw x10, 4(x4)
  add x9, x9, x10
  addi x2, x2, -1
  bnez x2, trip

  lw x8, 4(x5)
  getid x7, ID_TID_X
  slli x7, x7, 2
  add x8, x8, x7
  sw x9, 0(x8)
  exit
