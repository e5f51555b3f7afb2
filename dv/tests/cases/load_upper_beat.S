/* Divergent global loads whose active threads are all in 16 to 31, the
   second beat of the small build, into registers whose threads 0 to 15 hold
   live values. Each trip has one-line loads back to back, a load whose last
   thread crosses into the next line, a load over two lines (threads 16 to 23
   and 24 to 31), and a nested load of threads 24 to 31. The divergent regions
   hold loads only. Trips 0 to 3 use new lines and trips 4 to 7 read them
   again. Argument words: input (4 KB a warp), output, trips. */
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
  slli x8, x7, 2
  lw x9, 4(x5)
  add x8, x8, x9
  srli x7, x7, 5
  slli x7, x7, 12
  lw x3, 0(x5)
  add x3, x3, x7
  lw x2, 8(x5)
  slti x14, x6, 16
  slti x15, x6, 24
  li x9, 0
  li x7, 0

trip:
  # block of this trip, then live values in every thread
  andi x4, x7, 3
  slli x4, x4, 10
  add x4, x4, x3
  slli x1, x6, 3
  add x1, x1, x4
  addi x1, x1, 448
  slli x10, x6, 2
  add x4, x4, x10
  addi x10, x6, 100
  xori x11, x6, 0x33
  add x12, x6, x7
  addi x13, x6, -7
  fcvt.s.w f1, x6
  fcvt.s.w f2, x7

  # one line each, back to back, and one whose thread 31 is on the next line
  ssy one_line_done
  bnez x14, one_line_done
  lw x10, 0(x4)
  lw x11, 128(x4)
  flw f1, 256(x4)
  lbu x12, 1(x4)
  lh x13, 4(x4)
one_line_done:
  sync
  add x9, x9, x10
  xor x9, x9, x11
  fmv.x.w x10, f1
  add x9, x9, x10
  add x9, x9, x12
  xor x9, x9, x13

  # threads 16 to 23 on one line and 24 to 31 on the next
  ssy two_lines_done
  bnez x14, two_lines_done
  lw x11, 0(x1)
  flw f2, 4(x1)
two_lines_done:
  sync
  add x9, x9, x11
  fmv.x.w x11, f2
  xor x9, x9, x11

  # threads 24 to 31 inside threads 16 to 31, on one line
  addi x12, x6, 55
  ssy nested_done
  bnez x14, nested_done
  ssy inner_done
  bnez x15, inner_done
  lw x12, 384(x4)
inner_done:
  sync
nested_done:
  sync
  add x9, x9, x12

  addi x7, x7, 1
  bne x7, x2, trip

  sw x9, 0(x8)
  exit
