/* Loads whose active threads are lanes 16 to 31 only, the second beat of the small build.
   Argument words: input (two lines a warp), output (16 bytes a thread). */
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
  slli x7, x7, 4
  lw x8, 4(x5)
  add x8, x8, x7
  getid x3, ID_WARP
  slli x7, x3, 8
  lw x4, 0(x5)
  add x4, x4, x7
  slli x9, x6, 2
  add x13, x4, x9
  slti x14, x6, 16

  # lanes 16 to 31 load a fresh register from a line not yet in the L1
  ssy miss_done
  bnez x14, miss_done
  lw x10, 0(x13)
miss_done:
  sync

  # the second line brought in by every lane, then four loads of lanes 16 to 31 back to
  # back, all hits, so their responses often find the held result register busy
  lw x9, 128(x13)
  add x15, x9, x10
  ssy hit_done
  bnez x14, hit_done
  lw x11, 128(x13)
  lbu x12, 1(x13)
  flw f1, 124(x13)
  lw x10, -64(x13)
hit_done:
  sync

  # lanes 24 to 31 only, into a register already written by every lane
  slti x14, x6, 24
  ssy top_done
  bnez x14, top_done
  lhu x9, 130(x13)
top_done:
  sync

  fmv.x.w x7, f1
  add x15, x15, x7
  add x15, x15, x9
  sw x15, 0(x8)
  sw x10, 4(x8)
  sw x11, 8(x8)
  sw x12, 12(x8)
  exit
