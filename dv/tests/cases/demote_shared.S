/* A shared load completes while a global load of the warp is out, then the
   warp waits on the global load and is demoted */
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
  slli x13, x6, 2
  sw x7, 0(x13)
  lw x9, 0(x5)
  lw x14, 4(x5)
  slli x10, x7, 2
  add x9, x9, x10
  add x14, x14, x10
  li x11, 4
  li x15, 0
loop:
  lw x12, 0(x9)
  lw x4, 0(x13)
  add x15, x15, x12
  add x15, x15, x4
  addi x9, x9, 2047
  addi x9, x9, 1
  addi x11, x11, -1
  bnez x11, loop
  sw x15, 0(x14)
  exit
