/* Full-warp loads whose threads straddle two lines: at an offset of 4 bytes
   only thread 31 falls on the second line, at 64 bytes threads 16 to 31 do,
   and at -4 bytes only thread 0 is on the first line. In the small build the
   second line of the first two holds threads of the second beat only. Every
   trip reads lines of its own, and the next trip reads them again. Argument
   words: input (4 KB and a line a warp), output, trips. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_LANE
  getid x7, ID_TID_X
  getid x8, ID_CTA_X
  getid x9, ID_NTID_X
  mul x8, x8, x9
  add x7, x7, x8
  slli x8, x7, 2
  lw x9, 4(x5)
  add x8, x8, x9
  srli x7, x7, 5
  slli x11, x7, 7
  slli x7, x7, 12
  add x7, x7, x11
  lw x4, 0(x5)
  add x4, x4, x7
  addi x4, x4, 128
  slli x7, x6, 2
  add x4, x4, x7
  lw x2, 8(x5)
  li x9, 0
  li x3, 0

trip:
  lw x10, 4(x4)
  flw f1, 64(x4)
  lw x11, -4(x4)
  add x9, x9, x10
  fmv.x.w x12, f1
  xor x9, x9, x12
  add x9, x9, x11
  andi x12, x3, 1
  addi x3, x3, 1
  beqz x12, same_lines
  addi x4, x4, 256
same_lines:
  addi x2, x2, -1
  bnez x2, trip

  sw x9, 0(x8)
  exit
