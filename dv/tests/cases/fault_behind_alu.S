/* Thread 5 of CTA 0 makes a misaligned load at fault_site, and every warp
   follows the load with five integer instructions that depend neither on it
   nor on each other, so its warp issues as many of them as the scheduler
   allows before the address check returns. Argument words: buffer, output. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x19, ID_NTID_X
  lw x8, 0(x5)
  lw x9, 4(x5)
  mul x19, x19, x7
  add x19, x19, x6
  slli x10, x19, 2
  add x8, x8, x10
  add x9, x9, x10

  # one byte past the word for thread 5 of CTA 0
  addi x11, x6, -5
  seqz x11, x11
  seqz x12, x7
  and x11, x11, x12
  add x14, x8, x11
  li x2, 7
  li x4, 11
  li x13, 40
delay:
  addi x13, x13, -1
  bnez x13, delay

fault_site:
  lw x16, 0(x14)
  addi x1, x2, 1
  addi x3, x4, 2
  addi x15, x2, 3
  addi x17, x4, 4
  addi x18, x2, 5
  add x16, x16, x1
  add x16, x16, x3
  add x16, x16, x15
  add x16, x16, x17
  add x16, x16, x18
  sw x16, 0(x9)
  exit
