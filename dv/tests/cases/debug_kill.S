/* Lane 3 of warp 1 in one CTA makes a misaligned store while warp 0 of that CTA waits at the
   barrier and the other CTAs keep their sums in registers */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x8, ID_NTID_X
  mul x9, x7, x8
  add x9, x9, x6
  slli x11, x9, 2
  lw x10, 0(x5)
  add x10, x10, x11
  lw x12, 0(x10)
  fcvt.s.w f0, x12
  fmv.w.x f1, x0
  li x13, 0
  li x14, 48
sum:
  add x13, x13, x12
  xor x12, x12, x13
  fadd.s f1, f1, f0
  fmul.s f2, f1, f0
  fsub.s f3, f2, f1
  addi x14, x14, -1
  bnez x14, sum

  # only warp 1 of the chosen CTA goes on to the bad store
  lw x15, 4(x5)
  bne x7, x15, join
  getid x15, ID_WARP
  beqz x15, join
  getid x15, ID_LANE
  addi x15, x15, -3
  seqz x15, x15
  lw x10, 8(x5)
  add x10, x10, x11
  add x10, x10, x15
  .globl bad_store
bad_store:
  sw x13, 0(x10)
join:
  bar
  lw x10, 8(x5)
  add x10, x10, x11
  sw x13, 0(x10)
  fsw f3, 1024(x10)
  exit
