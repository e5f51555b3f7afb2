/* Warps below the divide count run four independent divides a trip whose
   sources have left the RFC, so the divides wait for the one divider in
   collectors and dispatch registers. The next two warps loop over nine FMAs
   with more accumulators than their RFC entries, so each FMA reads the MRF
   through a collector, and the other warps stream FMAs whose operands stay in
   the RFC. Argument words: divide warps, divide trips, FP trips, output. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_WARP
  slli x13, x6, 2
  lw x8, 0(x5)
  lw x10, 12(x5)
  add x10, x10, x13
  fcvt.s.w f11, x6
  li x11, 0x3f000000
  fmv.w.x f12, x11
  blt x7, x8, divides
  addi x8, x8, 2
  blt x7, x8, collected

  # FMA stream, every operand in the RFC
  lw x9, 8(x5)
  slli x9, x9, 1
  fmv.w.x f1, x0
  fmv.w.x f2, x0
  fmv.w.x f3, x0
  fmv.w.x f4, x0
stream:
  .rept 16
  fmadd.s f1, f11, f12, f1
  fmadd.s f2, f11, f12, f2
  fmadd.s f3, f11, f12, f3
  fmadd.s f4, f11, f12, f4
  .endr
  addi x9, x9, -1
  bnez x9, stream
  fadd.s f1, f1, f2
  fadd.s f3, f3, f4
  fadd.s f1, f1, f3
  fmv.x.w x4, f1
  sw x4, 0(x10)
  exit

  # divides whose sources are read from the MRF
divides:
  lw x9, 4(x5)
  addi x1, x6, 1000
  addi x2, x6, 7
  addi x3, x6, -2000
  addi x12, x7, 3
  li x14, 0
  fcvt.s.w f1, x1
  fcvt.s.w f2, x2
  fmv.w.x f3, x0
divide_trip:
  div x15, x1, x2
  rem x4, x3, x12
  divu x11, x1, x12
  fdiv.s f4, f1, f2
  add x14, x14, x15
  xor x14, x14, x4
  add x14, x14, x11
  fadd.s f3, f3, f4
  addi x9, x9, -1
  bnez x9, divide_trip
  fmv.x.w x4, f3
  add x14, x14, x4
  sw x14, 0(x10)
  exit

  # FMAs whose accumulators are read from the MRF
collected:
  lw x9, 8(x5)
  fmv.w.x f1, x0
  fmv.w.x f2, x0
  fmv.w.x f3, x0
  fmv.w.x f4, x0
  fmv.w.x f5, x0
  fmv.w.x f6, x0
  fmv.w.x f7, x0
  fmv.w.x f8, x0
  fmv.w.x f9, x0
collected_trip:
  fmadd.s f1, f11, f12, f1
  fmadd.s f2, f11, f12, f2
  fmadd.s f3, f11, f12, f3
  fmadd.s f4, f11, f12, f4
  fmadd.s f5, f11, f12, f5
  fmadd.s f6, f11, f12, f6
  fmadd.s f7, f11, f12, f7
  fmadd.s f8, f11, f12, f8
  fmadd.s f9, f11, f12, f9
  addi x9, x9, -1
  bnez x9, collected_trip
  fadd.s f1, f1, f2
  fadd.s f3, f3, f4
  fadd.s f5, f5, f6
  fadd.s f7, f7, f8
  fadd.s f1, f1, f3
  fadd.s f5, f5, f7
  fadd.s f1, f1, f5
  fadd.s f1, f1, f9
  fmv.x.w x4, f1
  sw x4, 0(x10)
  exit
