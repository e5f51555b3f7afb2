/* Lane 0 of every warp takes an AMOCAS lock, counts under it and releases it,
   while lane 1 stores to another word of the lock's line */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_LANE
  getid x7, ID_WARP
  lw x8, 0(x5)
  addi x9, x7, 1
  li x10, 1
  ssy done
  beq x6, x10, other
  bnez x6, done

  # lock at word 0, counter at word 8
take:
  li x11, 0
  amocas x11, x9, x8
  bnez x11, take
  lw x12, 32(x8)
  addi x12, x12, 1
  sw x12, 32(x8)
  sw x0, 0(x8)
  j done

  # one word a warp from word 16 on
other:
  slli x13, x7, 2
  add x13, x13, x8
  sw x9, 64(x13)
done:
  sync
  exit
