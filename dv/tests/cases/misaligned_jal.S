/* In every CTA, lanes 4 to 31 of warp 0 take a JAL to a misaligned target while warps 1 to 3
   stream FP, integer and divide results. Every CTA after the first runs on the slots of a killed one
   and first checks that its registers and fcsr read zero. Argument words: output, delay
   trips of warp 0, added trips per CTA. */
#include "simt.inc"

/* Warp register r of warp slot w is in logical bank (r + w) mod MRF_BANKS, and FP register
   fj is number 16 + j here. Apart from its counter, the burst loop writes registers of
   bank 1 only (with four-warp CTAs on aligned slots, in both builds) from instructions that
   read no register. Nothing then throttles issue and the write queue fills with bank 1
   writes, so the JAL's link write (x1 of warp 0, also bank 1) has to wait for a place. */
.macro burst n, p, q, a, b, c, fs, ft, fa, fb, fc, fd
  getid \p, ID_TID_X
  addi \p, \p, 1
  fcvt.s.w \fs, \p
  li \q, 0x3f000000
  fmv.w.x \ft, \q
  fdiv.s \fd, \fs, \ft
  div \c, \q, \p
  li \n, 24
1:
  addi \a, x0, 5
  fmv.w.x \fa, x0
  lui \b, 0x12345
  fmv.w.x \fb, x0
  addi \c, x0, -9
  fmv.w.x \fc, x0
  lui \a, 0x54321
  fmv.w.x \fd, x0
  addi \b, x0, 77
  fmv.w.x \fa, x0
  addi \n, \n, -1
  bnez \n, 1b

  fadd.s \fa, \fs, \ft
  fmadd.s \fb, \fs, \fs, \ft
  fmul.s \fc, \fs, \ft
  fadd.s \fa, \fa, \fb
  fadd.s \fa, \fa, \fc
  fadd.s \fa, \fa, \fd
  fmv.x.w \q, \fa
  add \q, \q, \a
  add \q, \q, \b
  add \q, \q, \c
  getid \p, ID_CTA_X
  slli \p, \p, 7
  getid \n, ID_TID_X
  add \p, \p, \n
  slli \p, \p, 3
  getid \n, ID_ARG
  lw \n, 0(\n)
  add \p, \p, \n
  sw \q, 4(\p)
  exit
.endm

  .section .text.start
  .globl _start
_start:
  # registers and fcsr of a fresh warp
  fresh_warp_or

  # thread and output slot of 8 bytes
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x8, ID_NTID_X
  mul x9, x7, x8
  add x9, x9, x6
  lw x10, 0(x5)
  slli x11, x9, 3
  add x10, x10, x11
  sw x1, 0(x10)

  # warp 0 goes to the jump after a delay that differs between CTAs
  getid x12, ID_WARP
  li x13, 1
  beq x12, x13, burst1
  li x13, 2
  beq x12, x13, burst2
  bnez x12, burst3

  lw x8, 4(x5)
  lw x12, 8(x5)
  andi x13, x7, 3
  mul x12, x12, x13
  add x8, x8, x12
delay:
  addi x8, x8, -1
  xor x2, x2, x8
  bnez x8, delay

  getid x13, ID_LANE
  sltiu x13, x13, 4
  ssy join
  bnez x13, low_lanes
  .globl bad_jal
bad_jal:
  jal x1, misaligned_target
low_lanes:
  sync
join:
  exit

burst1:
  burst x3, x7, x11, x4, x8, x12, f3, f7, f0, f4, f8, f12
burst2:
  burst x2, x6, x10, x3, x7, x11, f2, f6, f3, f7, f11, f15
burst3:
  burst x1, x5, x9, x2, x6, x10, f1, f5, f2, f6, f10, f14

  # a JAL target two bytes past a word boundary
  .p2align 2
  .2byte 0
misaligned_target:
  .2byte 0
