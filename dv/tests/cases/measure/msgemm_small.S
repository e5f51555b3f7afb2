/* SGEMM C = A x B for M = 256, N = 128 and any K that is a multiple of 8, small build.
   The structure is that of msgemm.S with a 2 x 2 register tile, because the small build
   gives a warp 16 registers when all 16 warp slots are used. A CTA of 256 threads computes
   a 32 x 32 block of C from double-buffered 8-step tiles of column-major A and of B. */
#include "simt.inc"

/* Registers: R = NX + NF = 8 + 8 = 16.
   x1 pa, x2 pb, x3 pst, x4 ga, x5 gb, x6 x7 staged words,
   f0-f3 accumulators (row i, column j in f(2i + j)), f4 f5 the two A values, f6 f7 the B values.
   Shared layout of each buffer (buffer 1 at +4096): As[k][r] at 128 + k * 128 + 4r,
   Bs[k][c] at 1152 + k * 128 + 4c, and the loop bound in the word at 0. */
.set BUFFER_STRIDE, 4096
.set BOUND, 0

.macro kstep k
  flw f4, \k*128(x1)
  flw f5, \k*128+4(x1)
  flw f6, \k*128(x2)
  flw f7, \k*128+4(x2)
  fmadd.s f0, f4, f6, f0
  fmadd.s f2, f5, f6, f2
  fmadd.s f1, f4, f7, f1
  fmadd.s f3, f5, f7, f3
.endm

  .section .text.start
  .globl _start
_start:
  getid x6, ID_ARG
  getid x7, ID_TID_X

  # gb = B + ((t / 32) * N + 32 cx + t % 32) * 4
  getid x3, ID_CTA_X
  lw x5, 4(x6)
  srli x1, x7, 5
  lw x2, 16(x6)
  mul x1, x1, x2
  slli x3, x3, 5
  add x1, x1, x3
  andi x2, x7, 31
  add x1, x1, x2
  slli x1, x1, 2
  add x5, x5, x1

  # ga = A + ((t / 32) * M + 32 cy + t % 32) * 4
  getid x3, ID_CTA_Y
  lw x4, 0(x6)
  srli x1, x7, 5
  lw x2, 20(x6)
  mul x1, x1, x2
  slli x3, x3, 5
  add x1, x1, x3
  andi x2, x7, 31
  add x1, x1, x2
  slli x1, x1, 2
  add x4, x4, x1

  # loop bound: at the end of tile i gb points at tile i + 2, past B + (K + 8) * N * 4 after the last
  lw x1, 12(x6)
  addi x1, x1, 8
  lw x2, 16(x6)
  mul x1, x1, x2
  slli x1, x1, 2
  lw x2, 4(x6)
  add x1, x1, x2
  sw x1, BOUND(x0)

  # pst = 128 + 4t, pa = 128 + 8 (t / 16), pb = 1152 + 8 (t % 16)
  slli x3, x7, 2
  addi x3, x3, 128
  srli x1, x7, 4
  slli x1, x1, 3
  addi x1, x1, 128
  andi x2, x7, 15
  slli x2, x2, 3
  addi x2, x2, 1152

  # first tile into buffer 0
  lw x6, 0(x4)
  lw x7, 0(x5)
  sw x6, 0(x3)
  sw x7, 1024(x3)
  lui x6, BUFFER_STRIDE >> 12
  xor x3, x3, x6
  add x4, x4, x6
  add x4, x4, x6
  add x5, x5, x6
  dead x6, x7, x0, 0
  fmv.w.x f0, x0
  fmv.w.x f1, x0
  fmv.w.x f2, x0
  fmv.w.x f3, x0
  bar

tile:
  # next tile's words, needed only after this tile is computed
  lw x6, 0(x4)
  lw x7, 0(x5)

  kstep 0
  kstep 1
  kstep 2
  kstep 3
  kstep 4
  kstep 5
  kstep 6
  kstep 7
  dead f4, f5, f6, 7
  dead f7, x0, x0, 1

  sw x6, 0(x3)
  sw x7, 1024(x3)

  # swap buffers and step both matrices by 8 rows (M = 256, N = 128)
  lui x6, BUFFER_STRIDE >> 12
  xor x1, x1, x6
  xor x2, x2, x6
  xor x3, x3, x6
  add x4, x4, x6
  add x4, x4, x6
  add x5, x5, x6
  lw x7, BOUND(x0)
  dead x6, x0, x0, 0
  bar
  bltu x5, x7, tile
  dead x1, x4, x5, 0

  # C[(32 cy + 2 ty + i) * N + 32 cx + 2 tx + j]
  getid x6, ID_ARG
  lw x6, 8(x6)
  getid x7, ID_TID_X
  getid x3, ID_CTA_Y
  srli x1, x7, 4
  slli x3, x3, 4
  add x1, x1, x3
  slli x1, x1, 10
  andi x2, x7, 15
  getid x3, ID_CTA_X
  slli x3, x3, 4
  add x2, x2, x3
  slli x2, x2, 3
  add x1, x1, x2
  add x1, x1, x6
  dead x2, x3, x6, 0
  dead x7, x0, x0, 0
  fsw f0, 0(x1)
  fsw f1, 4(x1)
  fsw f2, 512(x1)
  fsw f3, 516(x1)
  dead f0, f1, f2, 7
  dead f3, x1, x0, 1
  exit
