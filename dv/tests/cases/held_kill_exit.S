/* Every warp leaves six one-line loads in flight (three hits, three misses)
   and then, by CTA number: 0 exits at once, 1 makes a misaligned load in the
   faulting thread so that its CTA is killed, 2 lets threads 16 to 31 exit
   and reads the loads in the rest, 3 reads them all. Every CTA first checks
   that its registers and fcsr read zero, so a CTA started on the slots of an
   exited or killed warp sees any late write. Argument words: output (8 bytes
   a thread), input (2 KB a warp), faulting thread. */
#include "simt.inc"
  .section .text.start
  .globl _start
_start:
  fresh_warp_or

  getid x5, ID_ARG
  getid x6, ID_TID_X
  getid x7, ID_CTA_X
  getid x8, ID_NTID_X
  mul x9, x7, x8
  add x9, x9, x6
  lw x10, 0(x5)
  slli x11, x9, 3
  add x10, x10, x11
  sw x1, 0(x10)
  srli x11, x9, 5
  slli x11, x11, 11
  lw x12, 4(x5)
  add x12, x12, x11
  getid x11, ID_LANE
  slli x11, x11, 2
  add x12, x12, x11

  # faulting address: misaligned in the chosen thread of CTAs 1, 5, 9 and so on
  andi x4, x7, 3
  lw x13, 8(x5)
  xor x13, x13, x6
  seqz x13, x13
  addi x14, x4, -1
  seqz x14, x14
  and x13, x13, x14
  add x13, x13, x12

  # one line brought in and read, then three hits and three misses left in flight
  lw x14, 0(x12)
  add x3, x14, x6
  lw x14, 4(x12)
  lw x15, 512(x12)
  flw f1, 8(x12)
  lw x2, 1024(x12)
  lh x1, 12(x12)
  flw f2, 1536(x12)

  beqz x4, leave
  addi x11, x4, -2
  beqz x11, upper_leave
  addi x11, x4, -1
  bnez x11, read_all

  .globl fault_site
fault_site:
  lw x11, 0(x13)
  add x3, x3, x11

  # every live thread reads every load
read_all:
  add x3, x3, x14
  xor x3, x3, x15
  fmv.x.w x11, f1
  add x3, x3, x11
  xor x3, x3, x2
  add x3, x3, x1
  fmv.x.w x11, f2
  xor x3, x3, x11
  sw x3, 4(x10)
leave:
  exit

  # threads 16 to 31 leave first with the loads in flight, then the rest read them
upper_leave:
  getid x11, ID_LANE
  slti x11, x11, 16
  beqz x11, leave
  j read_all
