/* Six one-line loads a trip issued back to back, so that many are
   outstanding in every warp. They are read newest first, some DEAD-hinted and
   loaded again, others read once more after a later load, and the next trip
   loads into the same registers. Even trips move to six new lines, odd trips
   read the same lines again. Argument words: input (8 KB a warp), output
   (8 bytes a thread), trips. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_LANE
  getid x7, ID_TID_X
  getid x8, ID_CTA_X
  getid x9, ID_NTID_X
  mul x8, x8, x9
  add x7, x7, x8
  slli x8, x7, 3
  lw x9, 4(x5)
  add x8, x8, x9
  srli x7, x7, 5
  slli x7, x7, 13
  lw x4, 0(x5)
  add x4, x4, x7
  slli x7, x6, 2
  add x4, x4, x7
  lw x2, 8(x5)
  dead x5, x7, x0, 0
  li x9, 0
  li x3, 0
  fmv.w.x f4, x0

trip:
  lw x10, 0(x4)
  lw x11, 128(x4)
  flw f1, 256(x4)
  lw x12, 384(x4)
  flw f2, 512(x4)
  lh x13, 642(x4)

  # newest first, then a reload of a dead register
  add x9, x9, x13
  fadd.s f4, f4, f2
  dead x13, f2, x0, 2
  xor x9, x9, x12
  lw x13, 4(x4)
  fadd.s f4, f4, f1
  add x9, x9, x11
  dead x11, x12, x0, 0
  lw x12, 128(x4)
  add x9, x9, x10
  add x9, x9, x13
  xor x9, x9, x12
  fmv.x.w x14, f1
  xor x9, x9, x14
  add x9, x9, x10
  dead x12, x13, x14, 0
  dead f1, x0, x0, 1

  # even trips move on by six lines
  andi x15, x3, 1
  addi x3, x3, 1
  beqz x15, same_lines
  addi x4, x4, 768
same_lines:
  dead x15, x0, x0, 0
  addi x2, x2, -1
  bnez x2, trip

  fmv.x.w x14, f4
  sw x9, 0(x8)
  sw x14, 4(x8)
  exit
