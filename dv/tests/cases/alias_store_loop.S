/* One store in a 16-instruction loop, held in global memory early in a phase and completed
   from shared memory 16 trips later. Argument words: phases, lane pattern, pattern toggle,
   gate lines, trail, output. */
#include "simt.inc"
  .set TRIPS, 32
  .set GLOBAL_TRIPS, 4
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x8, ID_LANE
  lw x4, 0(x5)
  lw x14, 4(x5)
  lw x21, 8(x5)
  lw x9, 12(x5)
  lw x17, 16(x5)
  lw x10, 20(x5)

  # own word of each line
  slli x11, x8, 2
  add x9, x9, x11
  add x17, x17, x11
  add x10, x10, x11

  # shared word less trail word, values, lane bits
  sub x13, x11, x17
  slli x20, x6, 16
  addi x22, x6, 1
  mv x24, x8
  andi x25, x8, 1
  j clear

phase:
  # odd lanes go to shared memory in the global trips of the third and fourth phases
  andi x16, x4, 2
  srli x16, x16, 1
  and x16, x16, x25

  # The AMOADD waits at the L1's head until the gate store is acknowledged, and every younger
  # request of a line waits behind it
  sw x20, 0(x9)
  amoadd.w x0, x22, (x9)
  addi x9, x9, 128
  li x23, TRIPS
  j loop

  # The loop, the end of a phase and the clear loop share one line, which the clear loop
  # brings into the I-cache before the first phase
  .balign 128
loop:
  # lanes of this trip: bit (lane + trip) mod 32 of the pattern
  srl x12, x14, x24
  andi x12, x12, 1
  addi x24, x24, 1

  # the trail line in the first trips, the thread's shared word after them
  sltiu x15, x23, TRIPS - GLOBAL_TRIPS + 1
  or x15, x15, x16
  neg x15, x15
  and x15, x15, x13
  add x19, x17, x15

  ssy join
  pred x12
  .globl alias_store
alias_store:
  sw x20, 0(x19)
join:
  sync
  addi x20, x20, 1
  addi x17, x17, 128
  addi x23, x23, -1
  bnez x23, loop

  # The toggle makes the masks of trips 16 apart differ in every other phase
  xor x14, x14, x21
  li x15, TRIPS * 128
  sub x13, x13, x15
  addi x4, x4, -1
  bnez x4, phase
  j results

  # shared words of the thread, one a trip
clear:
  mv x18, x11
  li x23, TRIPS
clear_word:
  sw x0, 0(x18)
  addi x18, x18, 128
  addi x23, x23, -1
  bnez x23, clear_word
  j phase

results:
  # shared words of the thread to the output, one line a trip
  mv x18, x11
  li x23, TRIPS
dump:
  lw x12, 0(x18)
  sw x12, 0(x10)
  addi x18, x18, 128
  addi x10, x10, 128
  addi x23, x23, -1
  bnez x23, dump
  exit
