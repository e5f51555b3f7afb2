/* One thread of CTA 0 makes a misaligned load while its warps have an L1-hit load and a missed
   load in flight. Every CTA first checks that its registers and fcsr read zero, so a CTA
   started on the killed warps' slots sees any late write of theirs. Argument words: output
   (16 bytes a thread), input, faulting thread. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  fresh_warp_or

  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x8, ID_NTID_X
  mul x9, x7, x8
  add x9, x9, x6
  lw x10, 0(x5)
  slli x11, x9, 4
  add x10, x10, x11
  sw x1, 0(x10)
  lw x12, 4(x5)
  slli x11, x9, 2
  add x12, x12, x11
  li x11, 8192
  add x11, x11, x12
  lw x13, 8(x5)
  xor x13, x13, x6
  or x13, x13, x7
  seqz x13, x13
  add x13, x13, x11
  li x14, 8192
  add x13, x13, x14

  # a missed load read at once, then a hit and a miss left in flight
  lw x14, 0(x12)
  add x3, x14, x6
  lw x14, 0(x12)
  lw x15, 0(x11)

  .globl fault_site
fault_site:
  lw x2, 0(x13)

  # the survivors read both loads, then keep x14 and x15 busy in their RFC entries
  add x3, x3, x14
  xor x3, x3, x15
  xor x3, x3, x2
  li x4, 40
loop:
  add x14, x14, x6
  xor x15, x15, x14
  add x3, x3, x15
  addi x4, x4, -1
  bnez x4, loop

  sw x3, 4(x10)
  sw x14, 8(x10)
  sw x15, 12(x10)
  exit
