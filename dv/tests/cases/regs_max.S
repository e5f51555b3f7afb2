/* Every one of 32 integer and 32 FP registers holds its own value at once */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x1, ID_TID_X
  getid x2, ID_CTA_X
  getid x3, ID_NTID_X
  mul x2, x2, x3
  add x1, x1, x2
  .irp n, 2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30
  addi x\n, x1, \n
  .endr
  .irp n, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fcvt.s.w f\n, x1
  .endr
  .irp n, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fadd.s f\n, f\n, f\n
  .endr
  getid x31, ID_ARG
  lw x31, 0(x31)
  slli x1, x1, 8
  add x31, x31, x1
  .irp n, 2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30
  sw x\n, (4*\n)(x31)
  .endr
  .irp n, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fsw f\n, (128+4*\n)(x31)
  .endr
  exit
