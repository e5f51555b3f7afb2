/* Branches whose static guess (JAL and backward targets, fall-through
   otherwise) is right and wrong: uniform and divergent loops, forward
   branches both ways, a branch to the next instruction, back-to-back
   branches, and a call and return. Argument word: output. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_LANE
  getid x22, ID_CTA_X
  getid x23, ID_NTID_X
  mul x24, x22, x23
  add x24, x24, x6
  li x8, 0

  # uniform backward loop: the guess holds for nine trips and misses on the last
  li x9, 10
loop:
  addi x8, x8, 3
  addi x9, x9, -1
  bnez x9, loop

  # uniform forward branches, not taken and then taken
  bltz x9, skip_one
  addi x8, x8, 5
skip_one:
  beqz x9, skip_two
  addi x8, x8, 7
skip_two:
  beq x0, x0, next
next:
  addi x8, x8, 1

  # back-to-back branches, the first taken and the second not
  beqz x9, second
  addi x8, x8, 19
second:
  bnez x9, past
  addi x8, x8, 23
past:

  # call and return
  jal x1, add_seventeen
  addi x8, x8, 29

  # divergent forward branch
  andi x10, x7, 1
  ssy odd_even_join
  bnez x10, odd
  addi x8, x8, 11
  j odd_even_join
odd:
  addi x8, x8, 13
odd_even_join:
  sync

  # divergent backward loop, lane & 7 + 1 trips
  andi x11, x7, 7
  addi x11, x11, 1
  ssy lanes_join
lanes_loop:
  add x8, x8, x11
  addi x11, x11, -1
  bnez x11, lanes_loop
lanes_join:
  sync

  # nested uniform loops, the inner one ending on a not-taken backward branch
  li x12, 4
outer:
  li x13, 3
inner:
  add x8, x8, x12
  addi x13, x13, -1
  bgtz x13, inner
  addi x12, x12, -1
  bnez x12, outer

  # divergent loop around a divergent forward branch
  andi x14, x7, 3
  addi x14, x14, 2
  ssy nest_join
nest_loop:
  andi x15, x14, 1
  ssy inner_join
  beqz x15, inner_join
  addi x8, x8, 31
inner_join:
  sync
  addi x14, x14, -1
  bnez x14, nest_loop
nest_join:
  sync

  lw x16, 0(x5)
  slli x24, x24, 2
  add x16, x16, x24
  sw x8, 0(x16)
  exit

add_seventeen:
  addi x8, x8, 17
  ret
