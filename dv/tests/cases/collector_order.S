/* Warp 0 mixes shared FLWs and global LWs with FMAs whose accumulators are
   read from the MRF, so its memory and FP instructions queue for the same
   collectors. Warps 1 to 3 store and load shared words with all 32 lanes on
   one bank, so their refused accesses hold collectors, and warps 4 to 7 issue
   FMAs that read the MRF, so every collector is contended. Argument words:
   trips, output, global buffer. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_WARP
  slli x13, x6, 2
  lw x9, 0(x5)
  lw x10, 4(x5)
  add x10, x10, x13
  fcvt.s.w f11, x6
  li x11, 0x3f000000
  fmv.w.x f12, x11
  beqz x7, subject
  li x8, 4
  blt x7, x8, conflicts

  # FMAs whose accumulators are read from the MRF
  fmv.w.x f1, x0
  fmv.w.x f2, x0
  fmv.w.x f3, x0
  fmv.w.x f4, x0
  fmv.w.x f5, x0
  fmv.w.x f6, x0
  fmv.w.x f7, x0
  fmv.w.x f8, x0
  fmv.w.x f9, x0
  slli x9, x9, 1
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

  # every lane on one shared bank, a word of its own
conflicts:
  andi x12, x6, 31
  slli x12, x12, 7
  slli x14, x7, 2
  add x12, x12, x14
  li x14, 0
conflict_trip:
  sw x9, 0(x12)
  lw x15, 0(x12)
  sh x6, 0(x12)
  lw x16, 0(x12)
  add x14, x14, x15
  xor x14, x14, x16
  addi x9, x9, -1
  bnez x9, conflict_trip
  sw x14, 0(x10)
  exit

  # shared FLW and global LW between FMAs of the same warp
subject:
  lw x16, 8(x5)
  add x16, x16, x13
  li x12, 4096
  add x12, x12, x13
  fsw f11, 0(x12)
  li x14, 0
  fmv.w.x f13, x0
  fmv.w.x f1, x0
  fmv.w.x f2, x0
  fmv.w.x f3, x0
  fmv.w.x f4, x0
  fmv.w.x f5, x0
  fmv.w.x f6, x0
  fmv.w.x f7, x0
  fmv.w.x f8, x0
subject_trip:
  flw f10, 0(x12)
  fmadd.s f1, f11, f12, f1
  fmadd.s f2, f11, f12, f2
  fmadd.s f3, f11, f12, f3
  fmadd.s f4, f11, f12, f4
  lw x15, 0(x16)
  fmadd.s f5, f11, f12, f5
  fmadd.s f6, f11, f12, f6
  fmadd.s f7, f11, f12, f7
  fmadd.s f8, f11, f12, f8
  fadd.s f13, f13, f10
  add x14, x14, x15
  addi x9, x9, -1
  bnez x9, subject_trip
  fadd.s f1, f1, f2
  fadd.s f3, f3, f4
  fadd.s f5, f5, f6
  fadd.s f7, f7, f8
  fadd.s f1, f1, f3
  fadd.s f5, f5, f7
  fadd.s f1, f1, f5
  fadd.s f1, f1, f13
  fmv.x.w x4, f1
  add x4, x4, x14
  sw x4, 0(x10)
  exit
