/* Every thread streams stores, loads and AMOADDs over four lines of its own and runs integer
   and FMA chains over more registers than the RFC holds between them. Argument words: trips,
   compute rounds a trip, line buffer (512 bytes a thread), output (32 bytes a thread). */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x8, ID_NTID_X
  mul x7, x7, x8
  add x6, x6, x7
  lw x20, 0(x5)
  lw x21, 4(x5)
  lw x12, 8(x5)
  lw x13, 12(x5)
  slli x7, x6, 9
  add x12, x12, x7
  slli x7, x6, 5
  add x13, x13, x7

  # chain seeds
  addi x14, x6, 1
  li x11, 0
  mv x15, x6
  addi x16, x6, 7
  addi x17, x6, 3
  li x18, 0x9e3779b1
  fcvt.s.w f0, x0
  fcvt.s.w f14, x14
  li x7, 0x3f000000
  fmv.w.x f15, x7
  fmv.w.x f2, x0
  fmv.w.x f3, x0
  fmv.w.x f4, x0
  fmv.w.x f5, x0
  fmv.w.x f6, x0
  fmv.w.x f7, x0
  fmv.w.x f8, x0
  fmv.w.x f9, x0
  fmv.w.x f10, x0
  fmv.w.x f11, x0
  fmv.w.x f12, x0
  fmv.w.x f13, x0

trip:
  # memory work on the thread's own lines
  sw x14, 128(x12)
  lw x1, 0(x12)
  addi x19, x12, 256
  amoadd.w x2, x14, (x19)
  flw f1, 384(x12)

  # compute that reads none of the loads
  mv x9, x21
compute:
  fmadd.s f2, f14, f15, f2
  fmadd.s f3, f14, f15, f3
  fmadd.s f4, f14, f15, f4
  add x15, x15, x16
  fmadd.s f5, f14, f15, f5
  fmadd.s f6, f14, f15, f6
  xor x16, x16, x15
  fmadd.s f7, f14, f15, f7
  fmadd.s f8, f14, f15, f8
  mul x17, x17, x18
  fmadd.s f9, f14, f15, f9
  fmadd.s f10, f14, f15, f10
  add x17, x17, x15
  fmadd.s f11, f14, f15, f11
  fmadd.s f12, f14, f15, f12
  fmadd.s f13, f14, f15, f13
  addi x9, x9, -1
  bnez x9, compute

  # loaded and old values
  add x11, x11, x1
  add x11, x11, x2
  fadd.s f0, f0, f1
  addi x14, x14, 1
  addi x12, x12, 4
  addi x20, x20, -1
  bnez x20, trip

  # results
  fadd.s f2, f2, f3
  fadd.s f4, f4, f5
  fadd.s f6, f6, f7
  fadd.s f8, f8, f9
  fadd.s f10, f10, f11
  fadd.s f12, f12, f13
  fadd.s f2, f2, f4
  fadd.s f6, f6, f8
  fadd.s f10, f10, f12
  fadd.s f2, f2, f6
  fadd.s f2, f2, f10
  sw x11, 0(x13)
  fsw f0, 4(x13)
  fsw f2, 8(x13)
  sw x15, 12(x13)
  sw x16, 16(x13)
  sw x17, 20(x13)
  exit
