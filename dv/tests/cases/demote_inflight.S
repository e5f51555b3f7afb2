/* Loads into registers with dirty cached values, partial and full mask, then an immediate use */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x13, ID_LANE
  getid x14, ID_TID_X
  getid x15, ID_CTA_X
  getid x6, ID_NTID_X
  mul x15, x15, x6
  add x14, x14, x15

  addi x6, x14, 1
  slli x7, x14, 1
  add x7, x7, x14
  xori x8, x14, 0x55
  addi x9, x13, 100
  li x12, 7
  mul x10, x14, x12
  li x12, 11
  mul x11, x14, x12

  slli x15, x14, 2
  lw x4, 0(x5)
  add x4, x4, x15
  ssy loaded
  andi x12, x13, 1
  beqz x12, loaded
  lw x10, 0(x4)
loaded:
  sync
  lw x4, 4(x5)
  add x4, x4, x15
  lw x11, 0(x4)

  add x12, x10, x11
  add x12, x12, x6
  add x12, x12, x7
  add x12, x12, x8
  add x12, x12, x9
  lw x4, 8(x5)
  add x4, x4, x15
  sw x12, 0(x4)
  exit
