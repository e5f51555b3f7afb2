/* One warp loads, or adds 1 to, the word of each lane in a line that a table picks per lane */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_LANE
  lw x7, 0(x5)
  lw x8, 4(x5)
  lw x9, 8(x5)

  # word of the lane in its line, or in shared memory for a table entry of 0
  slli x10, x6, 2
  add x11, x7, x10
  lw x12, 0(x11)
  add x12, x12, x10

  # lanes below the first active lane are switched off
  sltu x13, x6, x8
  xori x13, x13, 1
  li x14, 1
  ssy access_done
  pred x13
  bnez x9, atomic
load_site:
  lw x15, 0(x12)
  j access_done
atomic:
amo_site:
  amoadd.w x15, x14, (x12)
access_done:
  sync

  # Read the result so that the warp is still live when the bus error returns
  add x13, x15, x14
  exit
