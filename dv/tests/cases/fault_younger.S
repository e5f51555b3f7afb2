/* One thread of CTA 0 faults at fault_site, and its warp has integer, FP, SFU and divide
   work right behind it. Every CTA runs the same code, so later CTAs land on the killed
   warps' slots and first check that their registers and fcsr read zero. Argument words:
   output, offset added to the faulting thread's address, faulting thread, access base,
   bytes between the CTAs' words (zero for shared memory). */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  # registers and fcsr of a fresh warp
  fresh_warp_or

  # thread, output slot of 16 bytes, access addresses
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x8, ID_NTID_X
  mul x9, x7, x8
  add x9, x9, x6
  lw x10, 0(x5)
  slli x11, x9, 4
  add x10, x10, x11
  sw x1, 0(x10)
  lw x12, 4(x5)
  lw x13, 8(x5)
  xor x13, x13, x6
  or x13, x13, x7
  seqz x13, x13
  mul x12, x12, x13
  lw x13, 12(x5)
  lw x14, 16(x5)
  mul x14, x14, x7
  add x13, x13, x14
  slli x11, x6, 2
  add x13, x13, x11
  add x12, x12, x13

  # operands: 0, tid + 1, -1, a large, a tenth and the smallest normal
  fmv.w.x f0, x0
  addi x11, x6, 1
  fcvt.s.w f1, x11
  li x14, -1
  fcvt.s.w f2, x14
  li x14, 0x7f000000
  fmv.w.x f3, x14
  li x14, 0x3dcccccd
  fmv.w.x f6, x14
  li x14, 0x00800000
  fmv.w.x f11, x14
  li x4, 7

  # an older store and load of the thread's own word
  sw x9, 0(x13)
  lw x14, 0(x13)

  # Three independent instructions follow the load, one more than may issue before its
  # check returns.
  .globl fault_site
fault_site:
  lw x14, 0(x12)
  addi x2, x6, 100
  fadd.s f5, f1, f6
  fmul.s f7, f3, f3
  mul x3, x2, x2
  fdiv.s f4, f1, f0
  fsqrt.s f8, f2
  frcp f9, f0
  flog2 f10, f2
  div x4, x2, x0
  fmul.s f12, f11, f11
  fmadd.s f13, f1, f3, f3
  fcvt.w.s x15, f7
  fexp2 f14, f3
  rem x1, x3, x11

  # the survivors keep the flags, then run flag-free work on the same registers
  csrr x8, fcsr
  sw x8, 4(x10)
  csrw fflags, x0
  fmv.s f4, f1
  fmv.s f5, f0
  fmv.s f7, f1
  fmv.s f8, f1
  fmv.s f13, f0
  li x8, 6
loop:
  fadd.s f4, f4, f1
  fmul.s f5, f1, f1
  fdiv.s f7, f5, f1
  fmul.s f8, f7, f1
  fmadd.s f13, f7, f8, f4
  add x2, x2, x6
  mul x3, x6, x8
  srl x4, x3, x8
  xor x15, x3, x11
  xor x1, x1, x2
  add x1, x1, x4
  xor x1, x1, x15
  addi x8, x8, -1
  bnez x8, loop

  # results and flags of the flag-free part
  csrr x8, fcsr
  sw x8, 8(x10)
  fadd.s f13, f13, f8
  fcvt.w.s x2, f13
  xor x1, x1, x2
  sw x1, 12(x10)
  exit
