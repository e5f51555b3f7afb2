/* Global loads whose data goes to the MRF write queue, each in flight while its warp issues 256
   more, so that later loads with other destinations carry the same sequence number. At seq s a
   round loads x20 over four lines, f20 over four lines and x26 from one line, then starts a DIV
   and an FSQRT.S. A loop of FMA and integer chains follows, and at seq s + 256 come a LW of x21
   and a FLW of f21 whose even lanes read shared memory and odd lanes four global lines, a LW of
   x27 from one line, a DIV and an FDIV.S. Nothing reads the loaded values before the round's
   end. Three rounds, each on new global lines. Argument words: rounds, A lines, A FP lines,
   single lines, B lines, B FP lines, second single lines, output. */
#include "simt.inc"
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
  lw x13, 12(x5)
  lw x1, 16(x5)
  lw x2, 20(x5)
  lw x29, 24(x5)
  lw x10, 28(x5)
  li x3, 0x400
  li x4, 0x1000

  # four-line addresses: warp x 512 + lane x 16, one-line addresses: warp x 128 + lane x 4
  slli x9, x7, 9
  slli x15, x8, 4
  add x9, x9, x15
  add x11, x11, x9
  add x12, x12, x9
  add x1, x1, x9
  add x2, x2, x9
  slli x9, x7, 7
  slli x15, x8, 2
  add x9, x9, x15
  add x13, x13, x9
  add x29, x29, x9

  # shared words of the mixed loads, written first
  mv x5, x9
  addi x31, x9, 512
  sw x6, 0(x5)
  fcvt.s.w f10, x6
  fsw f10, 0(x31)

  # even lanes shared
  andi x7, x8, 1
  addi x7, x7, -1
  xor x14, x1, x5
  and x14, x14, x7
  xor x14, x1, x14
  xor x24, x2, x31
  and x24, x24, x7
  xor x24, x2, x24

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
  lw x26, 0(x13)
  div x22, x17, x30
  fsqrt.s f22, f8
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

  # the ten instructions that bring the next loads to s + 256
  fadd.s f10, f0, f1
  fadd.s f11, f2, f3
  fadd.s f12, f4, f5
  fadd.s f13, f6, f7
  fadd.s f10, f10, f11
  fadd.s f12, f12, f13
  fadd.s f10, f10, f12
  fadd.s f24, f24, f10
  xor x25, x25, x17
  add x25, x25, x19

  .globl alias_loads
alias_loads:
  lw x21, 0(x14)
  flw f21, 0(x24)
  lw x27, 0(x29)
  div x23, x16, x30
  fdiv.s f23, f1, f9

  # every result of the round
  add x25, x25, x20
  add x25, x25, x21
  add x25, x25, x26
  add x25, x25, x27
  add x25, x25, x22
  add x25, x25, x23
  fadd.s f24, f24, f20
  fadd.s f24, f24, f21
  fadd.s f24, f24, f22
  fadd.s f24, f24, f23

  # new global lines for the next round
  add x11, x11, x4
  add x12, x12, x4
  add x1, x1, x4
  add x2, x2, x4
  add x13, x13, x3
  add x29, x29, x3
  xor x14, x1, x5
  and x14, x14, x7
  xor x14, x1, x14
  xor x24, x2, x31
  and x24, x24, x7
  xor x24, x2, x24
  addi x28, x28, -1
  bnez x28, round

  # one word of each thread a line
  getid x3, ID_NTID_X
  slli x3, x3, 2
  slli x9, x6, 2
  add x10, x10, x9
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
