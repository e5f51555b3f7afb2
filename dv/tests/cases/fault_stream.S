/* A stream of shared and global accesses in every warp, in which one thread
   of CTA 0 faults at fault_site. Integer, FP and divide work that does not
   depend on the faulting load follows it, then more stores, and none of it
   may become visible for warp 0 of CTA 0. Each thread has its own global
   words, 1 KB apart. Argument words: output, offset added to the faulting
   thread's address, faulting thread. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x22, ID_CTA_X
  slli x7, x22, 7
  add x7, x7, x6
  lw x8, 0(x5)
  slli x9, x6, 2
  slli x10, x7, 2
  add x10, x10, x8
  addi x23, x10, 2047
  addi x23, x23, 1
  addi x24, x23, 2047
  addi x24, x24, 1
  addi x25, x24, 2047
  addi x25, x25, 1

  # older accesses, all of which complete in every warp
  sw x6, 0(x9)
  lw x11, 0(x9)
  sw x11, 0(x10)
  lw x12, 1024(x10)
  addi x12, x12, 9
  sw x12, 512(x9)
  sw x12, 0(x23)
  lw x13, 512(x9)
  sw x13, 1024(x23)

  # the faulting thread of CTA 0 gets the offset
  lw x14, 4(x5)
  lw x15, 8(x5)
  xor x15, x15, x6
  or x15, x15, x22
  seqz x15, x15
  mul x14, x14, x15
  add x14, x14, x24
  li x20, 1000
  addi x21, x6, 3
  fcvt.s.w f1, x6

  .globl fault_site
fault_site:
  lw x16, 0(x14)
  addi x17, x6, 100
  mul x18, x17, x17
  div x19, x20, x21
  fmul.s f2, f1, f1
  fadd.s f3, f2, f1
  fsqrt.s f0, f2
  xor x17, x17, x18
  sw x17, 1024(x24)
  fsw f3, 0(x25)
  sw x19, 1024(x9)
  sw x16, 1024(x25)
  exit
