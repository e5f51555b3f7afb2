/* FMAs whose three sources and destination share one register bank */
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
  slli x10, x6, 2
  slli x15, x6, 4
  lw x11, 0(x5)
  add x11, x11, x10
  lw x12, 4(x5)
  add x12, x12, x10
  lw x13, 8(x5)
  add x13, x13, x10
  lw x14, 12(x5)
  add x14, x14, x15

  # f1, f5, f9 and f13 are 4 apart, so they share a bank in both builds.
  # The loads write the MRF, so the first FMA reads all three from one bank.
  flw f1, 0(x11)
  flw f5, 0(x12)
  flw f9, 0(x13)
  fmadd.s f13, f1, f5, f9
  fmsub.s f1, f5, f9, f1
  fnmadd.s f9, f13, f1, f9
  fnmsub.s f5, f9, f13, f5
  fmadd.s f13, f13, f5, f13
  fsw f13, 0(x14)
  fsw f1, 4(x14)
  fsw f9, 8(x14)
  fsw f5, 12(x14)
  exit
