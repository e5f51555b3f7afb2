/* Integer work of one thread: a hash loop, division corners, sub-word memory, calls and atomics */
#include "single.inc"
  .section .text.start
  .globl _start
_start:
  begin_trace
  la x1, arguments
  lw x2, 0(x1)
  lw x3, 4(x1)
  lw x4, 8(x1)
  mul x5, x4, x3
  add x5, x5, x2

  # hash loop
  li x6, 0x811c9dc5
  li x7, 0x01000193
  li x8, 40
hash:
  xor x6, x6, x5
  mul x6, x6, x7
  mulh x9, x6, x7
  mulhu x10, x6, x7
  mulhsu x11, x7, x6
  add x6, x6, x9
  srai x12, x6, 7
  srli x13, x6, 3
  sll x14, x6, x8
  sra x15, x6, x8
  sltu x16, x12, x13
  slt x17, x12, x13
  add x5, x5, x16
  sub x5, x5, x17
  addi x8, x8, -1
  bnez x8, hash

  # division corners
  li x18, 0x80000000
  li x19, -1
  div x20, x18, x19
  rem x21, x18, x19
  div x22, x6, x0
  divu x23, x6, x0
  rem x24, x6, x0
  remu x25, x6, x0
  li x26, -7
  li x27, 3
  div x28, x26, x27
  rem x29, x26, x27
  divu x30, x26, x27
  remu x31, x26, x27

  # sub-word loads and stores
  lw x10, 12(x1)
  sw x6, 0(x10)
  sb x5, 1(x10)
  sh x26, 6(x10)
  lb x11, 1(x10)
  lbu x12, 3(x10)
  lh x13, 6(x10)
  lhu x14, 2(x10)
  lw x15, 4(x10)

  # calls
  jal x1, twice
  auipc x16, 0x12345
  lui x17, 0xfedcb
  ori x17, x17, -1
  xori x18, x17, 0x555
  andi x19, x18, 0x7f0
  sltiu x20, x19, 2000
  slti x21, x26, -6

  # atomics on one word
  addi x10, x10, 8
  sw x27, 0(x10)
  amoadd.w x22, x26, (x10)
  amoswap.w x23, x6, (x10)
  amomin.w x24, x26, (x10)
  amomaxu.w x25, x5, (x10)
  amoxor.w x28, x18, (x10)
  amoand.w x29, x17, (x10)
  amoor.w x30, x19, (x10)
  amominu.w x31, x27, (x10)
  amomax.w x9, x26, (x10)
  lw x8, 0(x10)
  j finish

twice:
  add x15, x15, x15
  jalr x0, 0(x1)

finish:
  end_trace

  .data
  .balign 128
arguments:
  .word 5, 32, 3, scratch
scratch:
  .word 0x11223344, 0x55667788, 0, 0
