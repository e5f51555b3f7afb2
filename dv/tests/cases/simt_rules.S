/* SYNC on an empty stack, PRED with and without lanes left, divergent JALR, partial EXIT */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_LANE
  sync
  li x7, 1

  ssy pred_none
  pred x0
  li x7, 99
pred_none:
  sync
  addi x7, x7, 1

  ssy pred_odd
  andi x8, x6, 1
  pred x8
  addi x7, x7, 10
pred_odd:
  sync

  ssy indirect_done
  la x9, first
  la x10, second
  andi x11, x6, 2
  sltu x11, x0, x11
  sub x11, x0, x11
  xor x12, x9, x10
  and x12, x12, x11
  xor x9, x9, x12
jalr_site:
  jalr x13, 0(x9)
first:
  addi x7, x7, 100
  j indirect_done
second:
  addi x7, x7, 1000
  j indirect_done
indirect_done:
  sync

  ssy leave_done
  li x15, 28
  blt x6, x15, leave_done
  exit
leave_done:
  sync

  la x16, jalr_site
  sub x13, x13, x16
  lw x17, 0(x5)
  slli x18, x6, 3
  add x17, x17, x18
  sw x7, 0(x17)
  sw x13, 4(x17)
  exit
