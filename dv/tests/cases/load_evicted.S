/* Loads into a register whose ALU value was just evicted to the MRF write queue, read at once
   and again after the loaded value is evicted in turn. x6, x10, x14, x18, x22, x26 and x30
   share a logical bank in both builds. Argument words: input line, output (8 bytes a thread),
   trips. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x7, ID_LANE
  getid x8, ID_TID_X
  getid x9, ID_CTA_X
  getid x11, ID_NTID_X
  mul x9, x9, x11
  add x8, x8, x9
  slli x8, x8, 3
  lw x9, 4(x5)
  add x9, x9, x8
  lw x4, 0(x5)
  slli x8, x7, 2
  add x4, x4, x8
  lw x3, 8(x5)
  dead x5, x8, x11, 0

  # first touch of the line
  lw x10, 0(x4)
  add x2, x10, x7
  li x12, 0

trip:
  # an ALU value of x10, evicted by six results of its bank
  add x10, x2, x3
  addi x6, x10, 1
  addi x14, x7, 2
  addi x18, x7, 3
  addi x22, x6, 4
  addi x26, x7, 5
  addi x30, x14, 6

  # the load hits in the L1 while the evicted value may still be queued
  lw x10, 0(x4)
  add x2, x2, x10
  sub x12, x12, x6

  # evict the loaded value, then read it from the MRF
  addi x6, x3, 7
  add x14, x18, x22
  addi x18, x7, 9
  xor x22, x26, x30
  addi x26, x7, 11
  addi x30, x3, 12
  xor x12, x12, x10
  add x12, x12, x14
  xor x2, x2, x22

  addi x3, x3, -1
  bnez x3, trip

  sw x2, 0(x9)
  sw x12, 4(x9)
  exit
