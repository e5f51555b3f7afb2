/* Every warp runs a loop in which an FADD that reads a register from the MRF waits for a
   collector while a DEAD of three RFC entries is right behind it. Divides of slotless warps
   hold the collectors while they wait for the divider. One thread of every CTA makes a
   misaligned load in a trip that depends on the CTA, and the freed RFC slots go to warps of
   other CTAs, which use the same registers. Argument words: output, input, faulting thread,
   counter value of the fault in CTA 0, the amount it falls per CTA. */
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
  slli x9, x9, 2
  lw x10, 0(x5)
  add x10, x10, x9
  lw x13, 4(x5)
  add x13, x13, x9

  # two bytes of offset for the faulting thread
  lw x12, 8(x5)
  xor x12, x12, x6
  seqz x12, x12
  slli x12, x12, 1
  lw x14, 12(x5)
  lw x11, 16(x5)
  andi x15, x7, 3
  mul x11, x11, x15
  sub x14, x14, x11

  fcvt.s.w f2, x6
  li x11, 0x3fc00000
  fmv.w.x f3, x11
  fmv.w.x f7, x0
  li x1, 0
  li x8, 16
loop:
  xor x11, x8, x14
  seqz x11, x11
  mul x11, x11, x12
  add x11, x11, x13
  .globl fault_site
fault_site:
  lw x2, 0(x11)
  fadd.s f1, f2, f3
  addi x3, x8, 5
  slli x4, x8, 2
  div x7, x9, x4
  .rept 3
  fmul.s f4, f1, f2
  add x15, x3, x4
  fadd.s f5, f4, f1
  add x1, x1, x15
  fsub.s f8, f5, f3
  fadd.s f6, f2, f5
  dead f4, f5, x15, 3
  fadd.s f7, f7, f6
  fadd.s f7, f7, f8
  .endr
  add x1, x1, x7
  add x1, x1, x2
  addi x8, x8, -1
  bnez x8, loop

  fmv.x.w x2, f7
  xor x1, x1, x2
  sw x1, 0(x10)
  exit
