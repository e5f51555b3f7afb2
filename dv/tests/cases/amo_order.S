/* Per thread AMOADD, SW, LW, AMOADD and LW of one word, on lines shared by eight warps */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x8, ID_NTID_X
  mul x7, x7, x8
  add x7, x7, x6

  # word (g % 32) * 8 + g / 32, so every line holds words of every warp
  andi x9, x7, 31
  slli x9, x9, 3
  srli x10, x7, 5
  add x9, x9, x10
  slli x9, x9, 2
  lw x11, 0(x5)
  add x11, x11, x9

  # same-word sequence
  li x12, 3
  amoadd.w x13, x12, (x11)
  addi x14, x7, 1000
  sw x14, 0(x11)
  lw x15, 0(x11)
  amoadd.w x16, x12, (x11)
  lw x17, 0(x11)

  # results, four words a thread
  slli x18, x7, 4
  lw x19, 4(x5)
  add x19, x19, x18
  sw x13, 0(x19)
  sw x15, 4(x19)
  sw x16, 8(x19)
  sw x17, 12(x19)
  exit
