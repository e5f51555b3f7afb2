/* Warps that exit with loads in flight whose data is never read, the even lanes first and
   then the odd lanes. Every CTA first checks that its registers and fcsr read zero, so a CTA
   started on an exited warp's slot sees any late write. Argument words: input (one line a
   warp), output (8 bytes a thread). */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  fresh_warp_or

  getid x5, ID_ARG
  getid x6, ID_LANE
  getid x7, ID_TID_X
  getid x8, ID_CTA_X
  getid x9, ID_NTID_X
  mul x8, x8, x9
  add x7, x7, x8
  slli x8, x7, 3
  lw x9, 4(x5)
  add x9, x9, x8
  sw x1, 0(x9)
  slli x8, x7, 2
  lw x7, 0(x5)
  add x7, x7, x8

  # first touch of the line, read at once
  lw x10, 0(x7)
  add x11, x10, x6
  sw x11, 4(x9)

  # a hitting load in flight as the odd lanes exit
  lw x12, 0(x7)
  andi x13, x6, 1
  beqz x13, stay
  exit
stay:
  add x11, x11, x12
  sw x11, 4(x9)

  # a hit, a load of the line behind and an FP hit, none of them read
  lw x13, 0(x7)
  lw x14, 128(x7)
  flw f3, 0(x7)
  exit
