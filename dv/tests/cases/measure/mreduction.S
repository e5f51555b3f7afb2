/* Per-CTA sum of integers with a shared-memory tree and a barrier at every level */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x1, ID_ARG
  getid x2, ID_TID_X
  getid x3, ID_CTA_X
  getid x4, ID_NTID_X
  mul x5, x3, x4
  add x5, x5, x2
  slli x5, x5, 2
  lw x6, 0(x1)
  add x6, x6, x5
  lw x7, 0(x6)
  slli x8, x2, 2
  sw x7, 0(x8)
  dead x5, x6, x7, 0
  bar
  srli x9, x4, 1
  dead x4, x0, x0, 0

level:
  ssy level_done
  bgeu x2, x9, level_done
  slli x10, x9, 2
  add x10, x10, x8
  lw x11, 0(x10)
  lw x7, 0(x8)
  add x7, x7, x11
  sw x7, 0(x8)
  dead x7, x10, x11, 0
level_done:
  sync
  bar
  srli x9, x9, 1
  bnez x9, level
  dead x8, x9, x0, 0

  ssy done
  bnez x2, skip
  lw x7, 0(x0)
  lw x6, 4(x1)
  slli x5, x3, 2
  add x6, x6, x5
  sw x7, 0(x6)
  dead x5, x6, x7, 0
  dead x1, x2, x3, 0
  j done
skip:
  dead x1, x2, x3, 0
done:
  sync
  exit
