/* Every warp of a CTA passes a value to the same lane of the next warp through
   shared memory, two barriers a round, with a delay that differs per warp and
   round so that the warps reach each barrier in a different order */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_NTID_X
  getid x8, ID_CTA_X
  getid x15, ID_WARP
  lw x9, 4(x5)
  slli x10, x6, 2

  # same lane of the next warp, wrapping at the CTA's end
  addi x11, x6, 32
  sltu x12, x11, x7
  xori x12, x12, 1
  mul x12, x12, x7
  sub x11, x11, x12
  slli x11, x11, 2

  mul x13, x8, x7
  add x13, x13, x6
  addi x12, x13, 1

round:
  add x14, x9, x15
  andi x14, x14, 3
delay:
  beqz x14, arrive
  addi x14, x14, -1
  j delay
arrive:
  sw x12, 0(x10)
  bar
  lw x14, 0(x11)
  bar
  slli x12, x12, 1
  add x12, x12, x14
  add x12, x12, x9
  addi x9, x9, -1
  bnez x9, round

  lw x14, 0(x5)
  slli x13, x13, 2
  add x14, x14, x13
  sw x12, 0(x14)
  exit
