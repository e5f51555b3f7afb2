/* Eight warps spin on a flag that the ninth warp sets */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_WARP
  lw x8, 0(x5)
  li x9, 8
  ssy done
  bne x6, x9, spin
  li x10, 200
delay:
  addi x10, x10, -1
  bnez x10, delay
  li x11, 1
  sw x11, 0(x8)
  j done
spin:
  amoadd.w x7, x0, (x8)
  beqz x7, spin
done:
  sync
  getid x12, ID_TID_X
  slli x12, x12, 2
  lw x13, 4(x5)
  add x13, x13, x12
  addi x14, x6, 1
  sw x14, 0(x13)
  exit
