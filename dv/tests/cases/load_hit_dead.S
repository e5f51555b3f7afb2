/* Global loads that hit in the L1, each read by the next instruction and then marked dead.
   Argument words: input lines, number of lines, output (8 bytes a thread). */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_LANE
  slli x8, x6, 2
  getid x11, ID_TID_X
  getid x12, ID_CTA_X
  getid x13, ID_NTID_X
  mul x12, x12, x13
  add x11, x11, x12
  slli x11, x11, 3

  # Every argument word is read before the next one is loaded, so that no two loads of the
  # warp are in flight at once
  lw x9, 4(x5)
  slli x9, x9, 7
  lw x7, 0(x5)
  add x9, x9, x7
  lw x10, 8(x5)
  add x10, x10, x11
  dead x5, x11, x13, 0

  li x14, 0
  fmv.w.x f0, x0
line:
  # first touch of the line
  add x13, x7, x8
  lw x11, 0(x13)
  add x14, x14, x11
  dead x11, x13, x0, 0

  # lane orders 31 down to 1, then a word read by every lane
  li x12, 31
hit:
  xor x13, x6, x12
  slli x13, x13, 2
  add x13, x13, x7
  lw x15, 0(x13)
  add x14, x14, x15
  dead x15, x0, x0, 0
  lhu x16, 2(x13)
  xor x14, x14, x16
  dead x16, x0, x0, 0
  flw f1, 0(x13)
  fadd.s f0, f0, f1
  dead f1, x0, x0, 1
  slli x13, x12, 2
  add x13, x13, x7
  lw x15, 0(x13)
  sub x14, x14, x15
  dead x15, x13, x0, 0
  addi x12, x12, -1
  bnez x12, hit

  addi x7, x7, 128
  bne x7, x9, line

  sw x14, 0(x10)
  fsw f0, 4(x10)
  exit
