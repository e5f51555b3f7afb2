/* One bitonic merge stage: j steps from jstart down, with barriers while j fits in the CTA */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x1, ID_ARG
  getid x2, ID_CTA_X
  getid x3, ID_NTID_X
  getid x4, ID_TID_X
  mul x2, x2, x3
  add x2, x2, x4
  lw x5, 0(x1)
  lw x6, 4(x1)
  lw x7, 8(x1)
  and x8, x2, x6
  slli x9, x2, 2
  add x9, x9, x5
  dead x1, x4, x6, 0

step:
  xor x10, x2, x7
  ssy step_done
  bgeu x2, x10, idle
  slli x11, x10, 2
  add x11, x11, x5
  lw x12, 0(x9)
  lw x13, 0(x11)
  slt x4, x13, x12
  ssy swap_done
  # ascending blocks swap when a[i] > a[l], descending ones when a[i] < a[l]
  bnez x8, descending
  beqz x4, keep
  j swap
descending:
  slt x4, x12, x13
  beqz x4, keep
swap:
  sw x13, 0(x9)
  sw x12, 0(x11)
  dead x4, x11, x12, 0
  dead x13, x0, x0, 0
  j swap_done
keep:
  dead x4, x11, x12, 0
  dead x13, x0, x0, 0
swap_done:
  sync
  dead x10, x0, x0, 0
  j step_done
idle:
  dead x10, x0, x0, 0
step_done:
  sync
  bar
  bgeu x7, x3, finish
  srli x7, x7, 1
  bnez x7, step
finish:
  dead x2, x3, x5, 0
  dead x7, x8, x9, 0
  exit
