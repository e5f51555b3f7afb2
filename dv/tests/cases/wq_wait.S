/* Writes of warp 0's x4 held in the MRF write queue by reads of its bank. Argument words: reader
   trips, output (4 bytes a thread). */
#include "simt.inc"

/* Thirty reads a trip, all from the logical bank of warp 0's x4, with results in other banks */
.macro reader a0, a1, a2, f0, f1, f2, d0, d1, d2, d3, d4, d5, e0, e1, e2, e3, e4, e5, count
  getid x\a0, ID_TID_X
  addi x\a1, x\a0, 11
  slli x\a2, x\a0, 3
  fcvt.s.w f\f0, x\a0
  fcvt.s.w f\f1, x\a1
  fcvt.s.w f\f2, x\a2
  getid x\count, ID_ARG
  lw x\count, 0(x\count)
1:
  fmadd.s f\e0, f\f0, f\f1, f\f2
  add x\d0, x\a0, x\a1
  fmsub.s f\e1, f\f1, f\f2, f\f0
  xor x\d1, x\a1, x\a2
  fnmadd.s f\e2, f\f2, f\f0, f\f1
  sub x\d2, x\a2, x\a0
  fnmsub.s f\e3, f\f0, f\f2, f\f1
  or x\d3, x\a0, x\a2
  fmadd.s f\e4, f\f1, f\f0, f\f2
  and x\d4, x\a1, x\a0
  fmsub.s f\e5, f\f2, f\f1, f\f0
  add x\d5, x\a2, x\a1
  addi x\count, x\count, -1
  bnez x\count, 1b
  xor x1, x\d0, x\d1
  xor x1, x1, x\d2
  xor x1, x1, x\d3
  xor x1, x1, x\d4
  xor x1, x1, x\d5
  .irp f, \e0, \e1, \e2, \e3, \e4, \e5
  fmv.x.w x\count, f\f
  xor x1, x1, x\count
  .endr
  j done
.endm

/* A write of x4, GROUPS times six writes that read nothing, a second write of x4 and its read */
.macro round groups
  addi x4, x0, 1
  .rept \groups
  addi x3, x0, \groups
  addi x5, x0, 5
  addi x7, x0, 7
  addi x9, x0, 9
  addi x11, x0, 11
  addi x13, x0, 13
  .endr
  addi x4, x0, 2
  add x1, x1, x4
.endm

  .section .text.start
  .globl _start
_start:
  getid x2, ID_WARP
  beqz x2, writer
  .irp w, 1, 2, 3, 4, 5, 6, 7
  addi x2, x2, -1
  beqz x2, warp\w
  .endr
  j done

  # Warp w register n is in logical bank (w + n) mod banks, and fj is register 16 + j, so the
  # sources below share the bank of warp 0's x4 in both builds and every result goes to another
warp1:
  reader 3, 7, 11, 3, 7, 11, 2, 4, 6, 8, 10, 12, 0, 2, 4, 6, 8, 10, 14
warp2:
  reader 2, 6, 10, 2, 6, 10, 1, 3, 5, 7, 9, 11, 1, 3, 5, 7, 9, 11, 13
warp3:
  reader 1, 5, 9, 1, 5, 9, 2, 4, 6, 8, 10, 12, 0, 2, 4, 6, 8, 10, 14
warp4:
  reader 4, 8, 12, 4, 8, 12, 1, 3, 5, 7, 9, 11, 1, 3, 5, 7, 9, 11, 13
warp5:
  reader 3, 7, 11, 3, 7, 11, 2, 4, 6, 8, 10, 12, 0, 2, 4, 6, 8, 10, 14
warp6:
  reader 2, 6, 10, 2, 6, 10, 1, 3, 5, 7, 9, 11, 1, 3, 5, 7, 9, 11, 13
warp7:
  reader 1, 5, 9, 1, 5, 9, 2, 4, 6, 8, 10, 12, 0, 2, 4, 6, 8, 10, 14

  # Every register warp 0 writes apart from x4 is odd, so outside the bank of x4
writer:
  li x1, 0
  .irp groups, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24
  round \groups
  .endr

done:
  getid x2, ID_ARG
  lw x2, 4(x2)
  getid x6, ID_TID_X
  slli x6, x6, 2
  add x2, x2, x6
  sw x1, 0(x2)
  exit
