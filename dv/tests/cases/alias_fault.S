/* A warp faults at seq s + 256 while its own loads of seq s and s + 1 still wait for the L2,
   and the FMA and DIV issued behind the fault reuse the sequence numbers of that FLW and a DIV.
   The other warp of the faulting CTA is killed with the same loads in flight, and the second
   CTA runs every round to the end. In the second of three rounds the thread named by the
   arguments adds the offset to its address at alias_fault_site. Argument words: rounds, A
   lines, A FP lines, fault lines, output, faulting thread (CTA x 64 + thread), offset. */
#include "simt.inc"
.set ID_NCTA_X, 9
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_WARP
  getid x8, ID_LANE
  lw x28, 0(x5)
  lw x11, 4(x5)
  lw x12, 8(x5)
  lw x1, 12(x5)
  lw x10, 16(x5)
  lw x27, 20(x5)
  lw x23, 24(x5)
  li x4, 0x1000

  # four-line addresses of the CTA's warp: (CTA x 2 + warp) x 512 + lane x 16
  getid x13, ID_CTA_X
  slli x9, x13, 1
  add x9, x9, x7
  slli x9, x9, 9
  slli x15, x8, 4
  add x9, x9, x15
  add x11, x11, x9
  add x12, x12, x9
  add x1, x1, x9

  # offset of the faulting thread
  slli x9, x13, 6
  add x9, x9, x6
  xor x9, x9, x27
  seqz x9, x9
  neg x9, x9
  and x23, x23, x9

  # chain seeds and divisors
  addi x15, x6, 1
  mv x16, x6
  addi x17, x6, 3
  li x18, 0x9e3779b1
  mv x19, x6
  addi x30, x8, 3
  fcvt.s.w f8, x15
  li x9, 0x3f000000
  fmv.w.x f9, x9

round:
  lw x20, 0(x11)
  flw f20, 0(x12)
  div x22, x17, x30
  li x9, 15

work:
  fmadd.s f0, f8, f9, f0
  add x15, x15, x16
  fmadd.s f1, f8, f9, f1
  xor x16, x16, x15
  fmadd.s f2, f8, f9, f2
  mul x17, x17, x18
  fmadd.s f3, f8, f9, f3
  add x17, x17, x15
  fmadd.s f4, f8, f9, f4
  fmul.s f5, f9, f8
  fmadd.s f6, f8, f9, f6
  fadd.s f7, f7, f8
  sub x19, x19, x15
  fmadd.s f0, f9, f8, f0
  addi x9, x9, -1
  bnez x9, work

  # the twelve instructions that bring the fault to s + 256
  fadd.s f10, f0, f1
  fadd.s f11, f2, f3
  fadd.s f12, f4, f5
  fadd.s f13, f6, f7
  fadd.s f10, f10, f11
  fadd.s f12, f12, f13
  fadd.s f24, f24, f10
  addi x9, x28, -2
  seqz x9, x9
  neg x9, x9
  and x9, x9, x23
  add x9, x9, x1

  .globl alias_fault_site
alias_fault_site:
  lw x21, 0(x9)
  fmadd.s f21, f8, f9, f12
  div x26, x16, x30
  fadd.s f14, f10, f12

  # every result of the round
  add x25, x25, x20
  add x25, x25, x21
  add x25, x25, x22
  add x25, x25, x26
  fadd.s f24, f24, f20
  fadd.s f24, f24, f21
  fadd.s f24, f24, f14

  # new global lines for the next round
  add x11, x11, x4
  add x12, x12, x4
  add x1, x1, x4
  addi x28, x28, -1
  bnez x28, round

  # one word of each thread a line
  getid x3, ID_NTID_X
  getid x9, ID_CTA_X
  mul x9, x9, x3
  add x9, x9, x6
  slli x9, x9, 2
  add x10, x10, x9
  getid x9, ID_NCTA_X
  mul x3, x3, x9
  slli x3, x3, 2
  sw x25, 0(x10)
  add x10, x10, x3
  fsw f24, 0(x10)
  add x10, x10, x3
  sw x15, 0(x10)
  add x10, x10, x3
  sw x16, 0(x10)
  add x10, x10, x3
  sw x17, 0(x10)
  add x10, x10, x3
  sw x19, 0(x10)
  exit
