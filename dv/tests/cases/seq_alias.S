/* Every thread adds to one shared counter and then runs a long loop of integer and FMA chains
   that never reads the old value, so a warp whose AMOADD waits behind the other warps' atomics
   issues more than 256 instructions while it is in flight. Argument words: compute rounds,
   counter, output (16 bytes a thread). */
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
  lw x9, 0(x5)
  lw x12, 4(x5)
  lw x13, 8(x5)
  slli x7, x6, 4
  add x13, x13, x7

  # chain seeds
  addi x14, x6, 1
  mv x15, x6
  addi x16, x6, 7
  addi x17, x6, 3
  li x18, 0x9e3779b1
  fcvt.s.w f8, x14
  li x7, 0x3f000000
  fmv.w.x f9, x7
  fmv.w.x f0, x0
  fmv.w.x f1, x0
  fmv.w.x f2, x0
  fmv.w.x f3, x0
  fmv.w.x f4, x0
  fmv.w.x f5, x0
  fmv.w.x f6, x0
  fmv.w.x f7, x0

  # one counter for every thread
  amoadd.w x2, x14, (x12)

  # compute that reads none of it
compute:
  fmadd.s f0, f8, f9, f0
  fmadd.s f1, f8, f9, f1
  add x15, x15, x16
  fmadd.s f2, f8, f9, f2
  fmadd.s f3, f8, f9, f3
  xor x16, x16, x15
  fmadd.s f4, f8, f9, f4
  fmadd.s f5, f8, f9, f5
  mul x17, x17, x18
  fmadd.s f6, f8, f9, f6
  fmadd.s f7, f8, f9, f7
  add x17, x17, x15
  addi x9, x9, -1
  bnez x9, compute

  # results
  fadd.s f0, f0, f1
  fadd.s f2, f2, f3
  fadd.s f4, f4, f5
  fadd.s f6, f6, f7
  fadd.s f0, f0, f2
  fadd.s f4, f4, f6
  fadd.s f0, f0, f4
  sw x2, 0(x13)
  fsw f0, 4(x13)
  sw x15, 8(x13)
  sw x17, 12(x13)
  exit
