/* FENCE after mixed shared and global accesses, an access whose even lanes
   are shared and odd lanes global, stores scattered one thread per word over
   2 KB, and a stream of shared loads with a 4-lane bank conflict. Argument
   words: output, input. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_LANE
  getid x22, ID_CTA_X
  getid x23, ID_WARP
  slli x24, x22, 7
  add x24, x24, x6
  lw x8, 0(x5)
  lw x9, 4(x5)
  slli x10, x6, 2
  slli x25, x24, 2
  add x11, x8, x25
  add x12, x9, x25

  # shared and global stores and a global load, then FENCE
  sw x6, 0(x10)
  sw x24, 0(x11)
  lw x13, 0(x12)
  sw x13, 512(x10)
  sh x7, 1024(x11)
  fence
  lw x14, 0(x11)
  lw x15, 512(x10)
  lhu x16, 1024(x11)
  add x14, x14, x15
  add x14, x14, x16

  # one access with shared even lanes and global odd lanes
  andi x16, x7, 1
  sub x17, x11, x10
  mul x17, x17, x16
  add x17, x17, x10
  sw x14, 1024(x17)
  lw x18, 1024(x17)
  fence
  add x18, x18, x13

  # scattered stores: word (thread * 97) mod 512 of a 2 KB block
  li x19, 97
  mul x19, x24, x19
  andi x19, x19, 511
  slli x19, x19, 2
  add x19, x19, x8
  addi x19, x19, 2047
  sw x18, 1(x19)

  # shared loads in a stream, lanes 8 apart on one bank, after every warp has stored
  bar
  slli x20, x7, 4
  slli x21, x23, 2
  add x20, x20, x21
  lw x26, 0(x20)
  lw x27, 4(x20)
  lw x28, 8(x20)
  lw x29, 512(x20)
  lw x30, 516(x20)
  add x26, x26, x27
  add x26, x26, x28
  add x26, x26, x29
  add x26, x26, x30
  addi x31, x11, 2047
  addi x31, x31, 2047
  sw x26, 2(x31)
  fence
  exit
