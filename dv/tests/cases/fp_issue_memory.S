/* Warps below the memory count keep a load-store queue full, the next warp
   loops over a shared FLW and nine FMAs that do not read it, and the rest
   stream FMAs whose operands stay in the RFC. The memory work is chosen by
   a kind: 0 AMOADDs to x0 on a new line every trip, 1 two AMOADDs a trip
   whose old values are summed, on the warp's own two lines, 2 stores, a
   halfword store, a shared AMOADD and a load with all 32 lanes on one shared
   bank, 3 stores with every lane on a line of its own and a load of one of
   them. Argument words: memory warps, memory trips, FP trips, kind, memory
   buffer, output. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_WARP
  slli x13, x6, 2
  lw x8, 0(x5)
  lw x10, 20(x5)
  add x10, x10, x13
  fcvt.s.w f11, x6
  li x11, 0x3f000000
  fmv.w.x f12, x11
  blt x7, x8, memory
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

  # memory warps
memory:
  lw x9, 4(x5)
  lw x12, 16(x5)
  lw x4, 12(x5)
  addi x14, x7, 1
  li x11, 0
  beqz x4, new_lines
  addi x4, x4, -1
  beqz x4, own_lines
  addi x4, x4, -1
  beqz x4, one_bank

  # every lane on a line of its own, a new block of 32 lines every trip
  getid x15, ID_LANE
  slli x15, x15, 7
  add x12, x12, x15
  slli x15, x7, 2
  add x12, x12, x15
  li x15, 4096
scatter_trip:
  sw x14, 0(x12)
  sh x6, 64(x12)
  sw x11, 32(x12)
  lw x1, 0(x12)
  add x11, x11, x1
  add x12, x12, x15
  addi x9, x9, -1
  bnez x9, scatter_trip
  sw x11, 0(x10)
  exit

  # AMOADD to x0, a new line every trip
new_lines:
  add x12, x12, x13
  li x15, 1024
new_line_trip:
  amoadd.w x0, x14, (x12)
  add x12, x12, x15
  addi x9, x9, -1
  bnez x9, new_line_trip
  exit

  # two AMOADDs a trip on the warp's own two lines, their old values summed
own_lines:
  add x12, x12, x13
  li x15, 512
own_line_trip:
  amoadd.w x1, x14, (x12)
  add x12, x12, x15
  amoadd.w x2, x14, (x12)
  sub x12, x12, x15
  add x11, x11, x1
  add x11, x11, x2
  addi x9, x9, -1
  bnez x9, own_line_trip
  sw x11, 0(x10)
  exit

  # all 32 lanes on bank (warp) of the shared memory, one word each
one_bank:
  getid x12, ID_LANE
  slli x12, x12, 7
  slli x15, x7, 2
  add x12, x12, x15
  li x15, 4096
  add x15, x15, x12
one_bank_trip:
  sw x14, 0(x12)
  sh x9, 2(x12)
  amoadd.w x0, x14, (x12)
  sw x9, 0(x15)
  lw x1, 0(x12)
  add x11, x11, x1
  addi x9, x9, -1
  bnez x9, one_bank_trip
  lw x1, 0(x15)
  add x11, x11, x1
  sw x11, 0(x10)
  exit

  # shared FLW with FMAs behind it, away from the bank traffic above
refused:
  lw x9, 8(x5)
  li x15, 8192
  add x13, x13, x15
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
