/* Per-CTA sum of integers with a shared-memory tree and barriers */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x8, ID_NTID_X
  mul x9, x7, x8
  add x9, x9, x6
  slli x9, x9, 2
  lw x10, 0(x5)
  add x10, x10, x9
  lw x11, 0(x10)
  slli x12, x6, 2
  sw x11, 0(x12)
  dead x9, x10, x11, 0
  bar
  srli x13, x8, 1
  dead x8, x0, x0, 0

level:
  ssy level_done
  bgeu x6, x13, level_done
  slli x14, x13, 2
  add x14, x14, x12
  lw x15, 0(x14)
  lw x11, 0(x12)
  add x11, x11, x15
  sw x11, 0(x12)
  dead x11, x14, x15, 0
level_done:
  sync
  bar
  srli x13, x13, 1
  bnez x13, level
  dead x12, x13, x0, 0

  ssy done
  bnez x6, skip
  lw x11, 0(x0)
  lw x10, 4(x5)
  slli x9, x7, 2
  add x10, x10, x9
  sw x11, 0(x10)
  dead x9, x10, x11, 0
  dead x5, x6, x7, 0
  j done
skip:
  dead x5, x6, x7, 0
done:
  sync
  exit
