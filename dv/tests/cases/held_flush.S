/* Even warps fill their RFC slot with six dirty values and then wait on a
   missed load, so they are demoted and their slot is flushed. Odd warps run
   one-line loads that hit, each read at once, DEAD-hinted, loaded again and
   read twice, so their data returns through write-back while the even warps'
   flushes run. Warp regions start a line apart, so that they fall in
   different sets of the small build's L1. Argument words: input (4 KB and a
   line a warp), output (8 bytes a thread), trips. */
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
  andi x3, x7, 1
  slli x11, x7, 7
  slli x7, x7, 12
  add x7, x7, x11
  lw x4, 0(x5)
  add x4, x4, x7
  slli x7, x6, 2
  add x4, x4, x7
  lw x2, 8(x5)
  li x9, 0
  dead x5, x7, x0, 0
  bnez x3, loader

  # six dirty values, then a load of a new line that the next instruction reads
flusher:
  add x10, x6, x2
  xor x11, x10, x9
  slli x12, x11, 1
  sub x13, x12, x6
  or x14, x13, x2
  add x15, x14, x10
  lw x3, 0(x4)
  add x9, x9, x3
  add x9, x9, x10
  xor x9, x9, x11
  add x9, x9, x12
  xor x9, x9, x13
  add x9, x9, x14
  xor x9, x9, x15
  addi x4, x4, 128
  addi x2, x2, -1
  bnez x2, flusher
  sw x9, 0(x8)
  sw x4, 4(x8)
  exit

  # one-line hits, read at once, dead, loaded again and read twice
loader:
  lw x10, 0(x4)
  add x9, x9, x10
loader_trip:
  lw x10, 0(x4)
  add x9, x9, x10
  dead x10, x0, x0, 0
  lw x11, 128(x4)
  flw f1, 256(x4)
  lw x10, 0(x4)
  xor x9, x9, x11
  fmv.x.w x12, f1
  add x9, x9, x12
  add x13, x10, x11
  dead x11, x12, x0, 0
  fsub.s f2, f1, f1
  add x9, x9, x13
  xor x9, x9, x10
  fmv.x.w x13, f2
  add x9, x9, x13
  dead x10, x13, x0, 0
  fsgnj.s f1, f2, f2
  dead f1, f2, x0, 3
  addi x2, x2, -1
  bnez x2, loader_trip
  sw x9, 0(x8)
  exit
