/* Seventeen nested SSY overflow the 16-entry stack */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  li x6, 1
  sw x6, 0(x5)
  .rept 17
  ssy never
  .endr
  li x6, 2
  sw x6, 0(x5)
never:
  sync
  exit
