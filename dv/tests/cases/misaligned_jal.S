/* Lanes 4 to 31 of warp 0 of CTA 0 take a JAL to a misaligned target while every other
   warp streams FP and divide results, so the JAL's partial link write waits at write-back.
   Later CTAs reuse the killed warps' slots and first check that their registers and fcsr
   read zero. Argument words: output, trips of the faulting warp's delay loop. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  # registers and fcsr of a fresh warp
  .irp r, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  or x1, x1, x\r
  .endr
  .irp r, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  fmv.x.w x2, f\r
  or x1, x1, x2
  .endr
  csrr x2, fcsr
  or x1, x1, x2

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
  addi x11, x6, 1
  fcvt.s.w f1, x11
  li x12, 0x3f000000
  fmv.w.x f6, x12

  # warp 0 of CTA 0 goes to the jump, every other warp to the burst
  getid x12, ID_WARP
  or x12, x12, x7
  bnez x12, burst_start

  lw x8, 4(x5)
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
  j done

burst_start:
  li x8, 10
burst:
  fmadd.s f2, f1, f1, f1
  fmul.s f3, f1, f6
  fadd.s f4, f1, f1
  fdiv.s f5, f1, f6
  fmadd.s f7, f1, f6, f1
  div x2, x9, x11
  fsub.s f8, f1, f6
  mul x3, x9, x11
  fmul.s f9, f6, f6
  fmadd.s f10, f9, f1, f6
  addi x8, x8, -1
  bnez x8, burst

  fadd.s f2, f2, f3
  fadd.s f2, f2, f4
  fadd.s f2, f2, f5
  fadd.s f2, f2, f7
  fadd.s f2, f2, f8
  fadd.s f2, f2, f9
  fadd.s f2, f2, f10
  fmv.x.w x4, f2
  add x4, x4, x2
  add x4, x4, x3
  sw x4, 4(x10)
done:
  exit

  # a JAL target two bytes past a word boundary
  .p2align 2
  .2byte 0
misaligned_target:
  .2byte 0
