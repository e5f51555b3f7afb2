/* FP work of one thread: every rounding mode, flags, special values, conversions and FMA */
#include "single.inc"
  .section .text.start
  .globl _start
_start:
  begin_trace
  la x1, values
  flw f1, 0(x1)
  flw f2, 4(x1)
  flw f3, 8(x1)
  flw f4, 12(x1)
  flw f5, 16(x1)
  flw f6, 20(x1)
  flw f7, 24(x1)
  flw f8, 28(x1)
  flw f9, 32(x1)
  flw f10, 36(x1)

  # rounding modes
  fdiv.s f11, f1, f2, rne
  fdiv.s f12, f1, f2, rtz
  fdiv.s f13, f1, f2, rdn
  fdiv.s f14, f1, f2, rup
  fdiv.s f15, f1, f2, rmm
  fadd.s f16, f1, f3, rne
  fsub.s f17, f1, f3, rup
  fmul.s f18, f4, f4, rtz
  fsqrt.s f19, f1, rdn
  fsqrt.s f20, f5, rne
  csrr x2, fflags
  csrw fflags, x0

  # dynamic rounding
  li x3, 0
dynamic:
  csrw frm, x3
  fdiv.s f21, f2, f1, dyn
  fmadd.s f22, f1, f2, f3, dyn
  fcvt.w.s x4, f21, dyn
  fcvt.s.w f23, x3, dyn
  frrm x5
  csrr x6, fcsr
  addi x3, x3, 1
  li x7, 5
  blt x3, x7, dynamic
  csrwi frm, 0

  # special values
  fmin.s f24, f6, f7
  fmax.s f25, f6, f7
  fmin.s f26, f8, f1
  fmax.s f27, f9, f1
  fadd.s f28, f10, f10
  fmul.s f29, f10, f2
  fdiv.s f30, f3, f6
  fdiv.s f31, f6, f6
  fsqrt.s f0, f5
  fclass.s x8, f8
  fclass.s x9, f9
  fclass.s x10, f6
  fclass.s x11, f7
  fclass.s x12, f10
  feq.s x13, f8, f8
  flt.s x14, f9, f1
  fle.s x15, f6, f7
  fsflags x16, x0

  # conversions
  fcvt.w.s x17, f10
  fcvt.wu.s x18, f5
  fcvt.w.s x19, f8
  fcvt.wu.s x20, f2, rup
  li x21, -123457
  fcvt.s.w f1, x21, rdn
  fcvt.s.wu f2, x21, rup
  fmv.x.w x22, f9
  fsgnj.s f3, f1, f5
  fsgnjn.s f4, f1, f1
  fsgnjx.s f5, f1, f5

  # fused multiply-add and underflow
  fmadd.s f6, f4, f4, f1
  fmsub.s f7, f4, f4, f1
  fnmsub.s f8, f4, f4, f1, rtz
  fnmadd.s f9, f4, f4, f1, rup
  flw f11, 40(x1)
  fmul.s f12, f11, f11
  fmul.s f13, f11, f10
  fdiv.s f14, f11, f10
  fmadd.s f15, f11, f11, f11
  csrr x23, fcsr
  end_trace

  .data
  .balign 128
values:
  .float 1.0
  .float 3.0
  .float 16777216.0
  .float 1.1754944e-38
  .word 0xbf800000
  .word 0x80000000
  .word 0x00000000
  .word 0x7fa00000
  .word 0x7fc00000
  .float 3.4028235e38
  .word 0x00800001
