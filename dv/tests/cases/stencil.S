/* 5-point stencil on a W x H grid, border points copied */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_CTA_X
  getid x7, ID_NTID_X
  getid x8, ID_TID_X
  mul x6, x6, x7
  add x6, x6, x8
  getid x7, ID_CTA_Y
  getid x8, ID_NTID_Y
  getid x9, ID_TID_Y
  mul x7, x7, x8
  add x7, x7, x9
  lw x10, 0(x5)
  lw x11, 4(x5)
  mul x12, x7, x10
  add x12, x12, x6
  slli x12, x12, 2
  lw x13, 8(x5)
  add x13, x13, x12
  lw x14, 12(x5)
  add x14, x14, x12
  dead x12, x0, x0, 0
  flw f0, 0(x13)

  # interior when 1 <= gx < W-1 and 1 <= gy < H-1
  addi x15, x6, -1
  addi x8, x10, -2
  sltu x15, x15, x8
  addi x9, x7, -1
  addi x8, x11, -2
  sltu x9, x9, x8
  and x15, x15, x9
  dead x6, x7, x11, 0
  dead x8, x9, x0, 0
  ssy done
  beqz x15, border

  dead x15, x0, x0, 0
  slli x8, x10, 2
  sub x9, x13, x8
  flw f1, 0(x9)
  add x9, x13, x8
  flw f2, 0(x9)
  flw f3, -4(x13)
  flw f4, 4(x13)
  dead x8, x9, x10, 0
  dead x13, x0, x0, 0
  fadd.s f1, f1, f2
  fadd.s f1, f1, f3
  fadd.s f1, f1, f4
  dead f2, f3, f4, 7
  flw f5, 20(x5)
  fmul.s f1, f1, f5
  flw f6, 16(x5)
  dead x5, f5, x0, 2
  fmadd.s f0, f6, f0, f1
  dead f1, f6, x0, 3
  j store
border:
  dead x5, x10, x13, 0
  dead x15, x0, x0, 0
store:
  fsw f0, 0(x14)
  dead f0, x14, x0, 1
done:
  sync
  exit
