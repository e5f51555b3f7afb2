/* Warp 0 hits an illegal instruction while the other warps wait at a barrier */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_WARP
  getid x7, ID_TID_X
  ssy joined
  bnez x6, others
  li x10, 100
delay:
  addi x10, x10, -1
  bnez x10, delay
  ecall
others:
  li x11, 1000
  addi x12, x7, 7
  div x13, x11, x12
  lw x14, 0(x5)
  slli x15, x7, 2
  add x14, x14, x15
  lw x16, 0(x14)
joined:
  sync
  bar
  sw x13, 0(x14)
  exit

/* The kernel queued after the fault reads a register it never wrote */
  .globl after_fault
after_fault:
  getid x5, ID_ARG
  getid x7, ID_TID_X
  getid x8, ID_CTA_X
  getid x9, ID_NTID_X
  mul x8, x8, x9
  add x7, x7, x8
  li x8, 3
  mul x9, x7, x8
  add x9, x9, x20
  lw x14, 4(x5)
  slli x15, x7, 2
  add x14, x14, x15
  sw x9, 0(x14)
  exit
