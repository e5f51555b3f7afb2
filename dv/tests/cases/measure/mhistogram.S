/* Histogram of n values into 64 bins: each CTA counts its values in shared memory with
   shared atomics, then adds its 64 counts to the global bins with AMOADD */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x1, ID_ARG
  getid x2, ID_TID_X
  getid x3, ID_CTA_X
  getid x4, ID_NTID_X

  # clear the CTA's bins
  slli x5, x2, 2
  ssy cleared
  sltiu x6, x2, 64
  beqz x6, cleared
  sw x0, 0(x5)
cleared:
  sync
  bar

  # two values per thread, at i and i + ntid
  mul x3, x3, x4
  slli x3, x3, 1
  add x3, x3, x2
  lw x6, 0(x1)
  lw x7, 4(x1)
  li x8, 1
  ssy first_done
  bgeu x3, x6, first_done
  slli x9, x3, 2
  add x9, x9, x7
  lw x10, 0(x9)
  andi x10, x10, 63
  slli x10, x10, 2
  amoadd.w x0, x8, (x10)
  dead x9, x10, x0, 0
first_done:
  sync
  add x3, x3, x4
  dead x4, x0, x0, 0
  ssy second_done
  bgeu x3, x6, second_done
  slli x9, x3, 2
  add x9, x9, x7
  lw x10, 0(x9)
  andi x10, x10, 63
  slli x10, x10, 2
  amoadd.w x0, x8, (x10)
  dead x9, x10, x0, 0
second_done:
  sync
  dead x3, x6, x7, 0
  dead x8, x0, x0, 0
  bar

  # merge into the global bins
  ssy done
  sltiu x6, x2, 64
  beqz x6, skip
  lw x7, 0(x5)
  lw x8, 8(x1)
  add x8, x8, x5
  # The old count goes to x9 rather than x0, to keep this run clear of the x0 destination
  # fault that amo_x0 covers.
  amoadd.w x9, x7, (x8)
  dead x7, x8, x9, 0
  dead x1, x2, x5, 0
  dead x6, x0, x0, 0
  j done
skip:
  dead x1, x2, x5, 0
  dead x6, x0, x0, 0
done:
  sync
  exit
