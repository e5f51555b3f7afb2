/* Warps below the atomic count stream global AMOADDs that keep the load-store
   unit's global queue full. The next warp loops over a shared FLW and nine
   FMAs that do not read it, with more accumulators than its RFC entries, so
   the FLW is refused while FMAs that read the MRF issue behind it. Every
   other warp streams FMAs whose operands stay in the RFC. Argument words:
   atomic warps, atomic trips, FP trips, counters, output. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_WARP
  slli x13, x6, 2
  lw x8, 0(x5)
  lw x10, 16(x5)
  add x10, x10, x13
  fcvt.s.w f11, x6
  li x11, 0x3f000000
  fmv.w.x f12, x11
  blt x7, x8, atomics
  beq x7, x8, refused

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

  # AMOADD stream, a new line every trip
atomics:
  lw x9, 4(x5)
  lw x12, 12(x5)
  add x12, x12, x13
  li x15, 1024
  addi x14, x7, 1
atomic_trip:
  amoadd.w x0, x14, (x12)
  add x12, x12, x15
  addi x9, x9, -1
  bnez x9, atomic_trip
  exit

  # shared FLW with FMAs behind it
refused:
  lw x9, 8(x5)
  fsw f11, 0(x13)
  fmv.w.x f13, x0
  fmv.w.x f1, x0
  fmv.w.x f2, x0
  fmv.w.x f3, x0
  fmv.w.x f4, x0
  fmv.w.x f5, x0
  fmv.w.x f6, x0
  fmv.w.x f7, x0
  fmv.w.x f8, x0
  fmv.w.x f9, x0
refused_trip:
  flw f10, 0(x13)
  fmadd.s f1, f11, f12, f1
  fmadd.s f2, f11, f12, f2
  fmadd.s f3, f11, f12, f3
  fmadd.s f4, f11, f12, f4
  fmadd.s f5, f11, f12, f5
  fmadd.s f6, f11, f12, f6
  fmadd.s f7, f11, f12, f7
  fmadd.s f8, f11, f12, f8
  fmadd.s f9, f11, f12, f9
  fadd.s f13, f13, f10
  addi x9, x9, -1
  bnez x9, refused_trip
  fadd.s f1, f1, f2
  fadd.s f3, f3, f4
  fadd.s f5, f5, f6
  fadd.s f7, f7, f8
  fadd.s f1, f1, f3
  fadd.s f5, f5, f7
  fadd.s f1, f1, f5
  fadd.s f1, f1, f9
  fadd.s f1, f1, f13
  fmv.x.w x4, f1
  sw x4, 0(x10)
  exit
