/* One lane makes a misaligned store or a shared load beyond the CTA's size */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_LANE
  lw x7, 0(x5)
  lw x8, 4(x5)
  xor x10, x6, x8
  seqz x10, x10
  slli x11, x6, 2
  sw x6, 0(x11)
  beqz x7, misaligned

  slli x12, x10, 14
  add x11, x11, x12
  lw x13, 0(x11)
  j done

misaligned:
  lw x11, 8(x5)
  slli x12, x6, 2
  add x11, x11, x12
  slli x12, x10, 1
  add x11, x11, x12
  sw x6, 0(x11)
done:
  lw x11, 8(x5)
  sw x6, 128(x11)
  exit
