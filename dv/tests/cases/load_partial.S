/* Divergent loads into registers whose other lanes hold live values, and loads whose lanes
   span two lines or more. Argument words: input (4 lines a warp), strided input (32 lines),
   output (32 bytes a thread). */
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
  slli x7, x7, 5
  lw x8, 8(x5)
  add x8, x8, x7
  getid x3, ID_WARP
  slli x7, x3, 9
  lw x4, 0(x5)
  add x4, x4, x7
  slli x9, x6, 2
  add x13, x4, x9
  dead x7, x0, x0, 0

  # live values in every lane
  addi x10, x6, 1000
  slli x11, x6, 3
  xori x12, x6, 0x5a

  # odd lanes load x10 from a line not yet in the L1
  andi x14, x6, 1
  ssy odd_done
  beqz x14, odd_done
  lw x10, 0(x13)
odd_done:
  sync
  add x15, x10, x6
  sw x15, 0(x8)

  # lanes 0 to 15 load x11 from the same line, now a hit
  slti x14, x6, 16
  ssy low_done
  beqz x14, low_done
  lw x11, 4(x13)
low_done:
  sync
  xor x15, x11, x10
  sw x15, 4(x8)

  # lanes 16 to 31 load x12 from the same line
  ssy high_done
  bnez x14, high_done
  lw x12, -4(x13)
high_done:
  sync
  add x15, x12, x11
  sw x15, 8(x8)

  # lanes with bit 1 set load x10 under PRED from a new line
  ssy pred_done
  andi x14, x6, 2
  pred x14
  lw x10, 128(x13)
pred_done:
  sync
  sub x15, x10, x12
  sw x15, 12(x8)

  # Lanes 0 to 23 read the end of line 1, which the PRED load brought in, and lanes 24 to 31
  # the start of line 2, which misses. Then both lines hit, and then a hit line and a new one.
  lw x11, 160(x13)
  add x15, x11, x6
  sw x15, 16(x8)
  lw x12, 192(x13)
  xor x15, x12, x11
  lw x11, 320(x13)
  add x15, x15, x11
  sw x15, 20(x8)

  # odd lanes over both lines into a register whose even lanes are live
  andi x14, x6, 1
  ssy span_done
  beqz x14, span_done
  lw x12, 224(x13)
span_done:
  sync
  add x15, x12, x10
  sw x15, 24(x8)

  # every lane on a line of its own, lanes 8 to 23 only, into a register live in all lanes
  lw x7, 4(x5)
  slli x14, x6, 7
  add x7, x7, x14
  slli x14, x3, 2
  add x7, x7, x14
  addi x14, x6, -8
  sltiu x14, x14, 16
  ssy stride_done
  beqz x14, stride_done
  lw x10, 0(x7)
stride_done:
  sync
  lw x11, 0(x7)
  xor x15, x10, x11
  add x15, x15, x12
  sw x15, 28(x8)
  exit
