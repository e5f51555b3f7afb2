/* C = A x B from 16 x 16 shared-memory tiles, each thread a 1 x 4 strip that reuses one A value */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x8, ID_CTA_Y
  lw x9, 0(x5)
  lw x10, 4(x5)
  lw x11, 8(x5)
  lw x12, 12(x5)
  lw x13, 16(x5)
  dead x5, x0, x0, 0
  srli x14, x6, 2
  andi x15, x6, 3
  slli x15, x15, 2
  li x16, 0
  li x24, 4

tile:
  li x17, 0
load:
  slli x18, x17, 6
  add x18, x18, x6
  srli x19, x18, 4
  andi x20, x18, 15
  slli x21, x8, 4
  add x21, x21, x19
  mul x21, x21, x12
  add x21, x21, x16
  add x21, x21, x20
  slli x21, x21, 2
  add x21, x21, x9
  lw x22, 0(x21)
  slli x23, x18, 2
  sw x22, 0(x23)
  add x21, x16, x19
  mul x21, x21, x13
  slli x22, x7, 4
  add x21, x21, x22
  add x21, x21, x20
  slli x21, x21, 2
  add x21, x21, x10
  lw x22, 0(x21)
  sw x22, 1024(x23)
  addi x17, x17, 1
  blt x17, x24, load
  dead x17, x18, x19, 0
  dead x23, x0, x0, 0
  bar

  slli x20, x14, 6
  slli x21, x15, 2
  addi x21, x21, 1024
  li x22, 16
kloop:
  flw f4, 0(x20)
  flw f5, 0(x21)
  flw f6, 4(x21)
  flw f7, 8(x21)
  flw f8, 12(x21)
  fmadd.s f0, f4, f5, f0
  fmadd.s f1, f4, f6, f1
  fmadd.s f2, f4, f7, f2
  fmadd.s f3, f4, f8, f3
  dead f4, f5, f6, 7
  dead f7, f8, x0, 3
  addi x20, x20, 4
  addi x21, x21, 64
  addi x22, x22, -1
  bnez x22, kloop
  dead x20, x21, x22, 0
  bar
  addi x16, x16, 16
  blt x16, x12, tile
  dead x6, x9, x10, 0
  dead x12, x16, x24, 0

  slli x21, x8, 4
  add x21, x21, x14
  mul x21, x21, x13
  slli x22, x7, 4
  add x21, x21, x22
  add x21, x21, x15
  slli x21, x21, 2
  add x21, x21, x11
  dead x7, x8, x13, 0
  dead x11, x14, x15, 0
  dead x22, x0, x0, 0
  fsw f0, 0(x21)
  fsw f1, 4(x21)
  fsw f2, 8(x21)
  fsw f3, 12(x21)
  dead f0, f1, f2, 7
  dead f3, x21, x0, 1
  exit
