/* Missed loads whose warps are demoted and promoted again while the data is out, at a small
   active limit. Trips alternate x10 and x15 as the load destination, and the other register
   is an ALU value kept in the RFC, so a load written into a slot that its warp no longer owns
   lands on a live entry. Argument words: input, output (16 bytes a thread), trip pairs, bytes
   between trips. */
#include "simt.inc"

/* A load, a barrier on odd trips, a delay of 0 to 48 rounds from the warp and the trip, then
   reads of the loaded register */
.macro trip dest, temp, barrier
  lw \dest, 0(x4)
  .if \barrier
  bar
  .endif
  add x14, x9, x8
  andi x14, x14, 3
  slli x14, x14, 4
1:
  beqz x14, 2f
  add \temp, x11, x6
  xor x12, x12, \temp
  add x11, x11, \temp
  addi x14, x14, -1
  j 1b
2:
  add x13, x13, \dest
  xor x12, x12, \dest
  add x4, x4, x2
  addi x8, x8, 1
.endm

  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x8, ID_NTID_X
  mul x7, x7, x8
  add x6, x6, x7
  getid x9, ID_WARP
  slli x7, x6, 2
  lw x4, 0(x5)
  add x4, x4, x7
  slli x7, x6, 4
  lw x3, 4(x5)
  add x3, x3, x7
  lw x7, 8(x5)
  lw x2, 12(x5)
  dead x5, x0, x0, 0
  li x8, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x10, 0
  li x15, 0

pair:
  trip x10, x15, 0
  trip x15, x10, 1
  addi x7, x7, -1
  bnez x7, pair

  sw x11, 0(x3)
  sw x12, 4(x3)
  sw x13, 8(x3)
  xor x10, x10, x15
  sw x10, 12(x3)
  exit
