/* Divergent JALR whose second group jumps to a misaligned target */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_LANE
  lw x7, 0(x5)
  lw x8, 4(x5)
  slli x9, x6, 2
  add x7, x7, x9

  /* lanes from the split lane on get target + 2 */
  slt x10, x6, x8
  xori x10, x10, 1
  slli x10, x10, 1
  la x11, target
  add x11, x11, x10
  li x1, 0x5a5a
  ssy join

  .globl bad_jump
bad_jump:
  jalr x1, 0(x11)
  j join

target:
  sw x1, 0(x7)
  sync
join:
  sw x6, 128(x7)
  exit
