/* One bitonic merge stage: j steps from jstart down, with barriers while j fits in the CTA */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_CTA_X
  getid x7, ID_NTID_X
  getid x8, ID_TID_X
  mul x6, x6, x7
  add x6, x6, x8
  lw x9, 0(x5)
  lw x10, 4(x5)
  lw x11, 8(x5)
  dead x5, x8, x0, 0
  and x12, x6, x10
  dead x10, x0, x0, 0
  slli x20, x6, 2
  add x20, x20, x9

step:
  xor x13, x6, x11
  ssy step_done
  bgeu x6, x13, step_done
  slli x21, x13, 2
  add x21, x21, x9
  lw x14, 0(x20)
  lw x15, 0(x21)
  slt x16, x15, x14
  ssy swap_done
  # ascending blocks swap when a[i] > a[l], descending ones when a[i] < a[l]
  bnez x12, descending
  beqz x16, swap_done
  j swap
descending:
  slt x16, x14, x15
  beqz x16, swap_done
swap:
  sw x15, 0(x20)
  sw x14, 0(x21)
swap_done:
  sync
  dead x14, x15, x16, 0
  dead x21, x0, x0, 0
step_done:
  sync
  dead x13, x0, x0, 0
  bar
  bgeu x11, x7, finish
  srli x11, x11, 1
  bnez x11, step
finish:
  dead x6, x7, x9, 0
  dead x11, x12, x20, 0
  exit
