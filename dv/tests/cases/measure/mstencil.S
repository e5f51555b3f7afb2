/* 5-point stencil out = c0 * centre + c1 * (north + south + west + east), border points copied */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x1, ID_ARG
  getid x2, ID_CTA_X
  getid x3, ID_NTID_X
  getid x4, ID_TID_X
  mul x2, x2, x3
  add x2, x2, x4
  getid x3, ID_CTA_Y
  getid x4, ID_NTID_Y
  getid x5, ID_TID_Y
  mul x3, x3, x4
  add x3, x3, x5
  lw x6, 0(x1)
  lw x7, 4(x1)
  mul x8, x3, x6
  add x8, x8, x2
  slli x8, x8, 2
  lw x9, 8(x1)
  add x9, x9, x8
  lw x10, 12(x1)
  add x10, x10, x8
  flw f0, 0(x9)

  # interior when 1 <= gx < W-1 and 1 <= gy < H-1
  addi x2, x2, -1
  addi x4, x6, -2
  sltu x2, x2, x4
  addi x3, x3, -1
  addi x4, x7, -2
  sltu x3, x3, x4
  and x2, x2, x3
  dead x3, x4, x5, 0
  dead x7, x8, x0, 0
  ssy done
  beqz x2, border

  slli x6, x6, 2
  sub x4, x9, x6
  flw f1, 0(x4)
  add x4, x9, x6
  flw f2, 0(x4)
  fadd.s f1, f1, f2
  flw f2, -4(x9)
  fadd.s f1, f1, f2
  flw f2, 4(x9)
  dead x2, x4, x6, 0
  dead x9, x0, x0, 0
  fadd.s f1, f1, f2
  flw f2, 20(x1)
  fmul.s f1, f1, f2
  flw f2, 16(x1)
  dead x1, x0, x0, 0
  fmadd.s f0, f2, f0, f1
  dead f1, f2, x0, 3
  fsw f0, 0(x10)
  dead f0, x10, x0, 1
  j done
border:
  fsw f0, 0(x10)
  dead f0, x10, x1, 1
  dead x2, x6, x9, 0
done:
  sync
  exit
