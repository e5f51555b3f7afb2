/* Every warp loads its own line four times a trip, so most of those loads
   return through the held result register, and loads over two and four lines
   between them go through the MRF write queue, so their completions meet the
   held results on the load-store write-back port. Argument words: trips,
   buffer, output. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_WARP
  lw x8, 0(x5)
  lw x9, 4(x5)
  lw x10, 8(x5)
  slli x11, x6, 2
  add x10, x10, x11

  # own line, two-line and four-line addresses
  andi x12, x6, 31
  slli x12, x12, 2
  slli x13, x7, 7
  add x13, x13, x9
  add x13, x13, x12
  slli x20, x6, 3
  add x20, x20, x9
  li x14, 4096
  add x20, x20, x14
  slli x22, x6, 4
  add x22, x22, x9
  li x14, 8192
  add x22, x22, x14
  li x1, 0

trip:
  lw x16, 0(x13)
  lw x17, 0(x13)
  lw x18, 0(x20)
  lw x19, 0(x13)
  lw x21, 0(x22)
  lw x23, 0(x13)
  add x1, x1, x16
  xor x1, x1, x17
  add x1, x1, x18
  sub x1, x1, x19
  add x1, x1, x21
  xor x1, x1, x23
  addi x8, x8, -1
  bnez x8, trip

  sw x1, 0(x10)
  exit
