/* SGEMM C = A x B for M = 256, N = 128 and any K that is a multiple of 8, large build.
   A CTA of 512 threads computes a 64 x 64 block of C, each thread a 2 x 4 register tile.
   A is stored column-major (as its transpose, K x M), so that each k row of a tile is one
   coalesced line. Tiles of 8 k steps are staged through two shared-memory buffers: the next
   tile's global loads are issued before the current tile is computed and stored after it. */
#include "simt.inc"

/* Registers: R = NX + NF = 8 + 12 = 20, the per-warp budget at 48 warps. A 4 x 4 tile needs
   24 FP registers before any pointer, so 2 x 4 is the largest tile that fits.
   x1 pa, x2 pb (shared read pointers), x3 pst (shared store pointer),
   x4 ga, x5 gb (global pointers of the next tile), x6 x7 staged words,
   f0-f7 accumulators (row i, column j in f(4i + j)), f8 f9 the two A values, f10 f11 two B values.
   Shared layout of each buffer (buffer 1 at +8192): As[k][r] at 128 + k * 256 + 4r,
   Bs[k][c] at 2176 + k * 256 + 4c, and the loop bound in the word at 0, in reach of x0. */
.set BUFFER_STRIDE, 8192
.set BOUND, 0

/* One k step: two A values against four B values, two B values at a time */
.macro kstep k
  flw f8, \k*256(x1)
  flw f9, \k*256+4(x1)
  flw f10, \k*256(x2)
  flw f11, \k*256+4(x2)
  fmadd.s f0, f8, f10, f0
  fmadd.s f4, f9, f10, f4
  fmadd.s f1, f8, f11, f1
  fmadd.s f5, f9, f11, f5
  flw f10, \k*256+8(x2)
  flw f11, \k*256+12(x2)
  fmadd.s f2, f8, f10, f2
  fmadd.s f6, f9, f10, f6
  fmadd.s f3, f8, f11, f3
  fmadd.s f7, f9, f11, f7
.endm

  .section .text.start
  .globl _start
_start:
  getid x6, ID_ARG
  getid x7, ID_TID_X

  # gb = B + ((t / 64) * N + 64 cx + t % 64) * 4
  getid x3, ID_CTA_X
  lw x5, 4(x6)
  srli x1, x7, 6
  lw x2, 16(x6)
  mul x1, x1, x2
  slli x3, x3, 6
  add x1, x1, x3
  andi x2, x7, 63
  add x1, x1, x2
  slli x1, x1, 2
  add x5, x5, x1

  # ga = A + ((t / 64) * M + 64 cy + t % 64) * 4
  getid x3, ID_CTA_Y
  lw x4, 0(x6)
  srli x1, x7, 6
  lw x2, 20(x6)
  mul x1, x1, x2
  slli x3, x3, 6
  add x1, x1, x3
  andi x2, x7, 63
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

  # pst = 1152 + 4t, centred on the two stores, pa = 128 + 8 (t / 16), pb = 2176 + 16 (t % 16)
  slli x3, x7, 2
  addi x3, x3, 1152
  srli x1, x7, 4
  slli x1, x1, 3
  addi x1, x1, 128
  andi x2, x7, 15
  slli x2, x2, 4
  addi x2, x2, 2047
  addi x2, x2, 129

  # first tile into buffer 0
  lw x6, 0(x4)
  lw x7, 0(x5)
  sw x6, -1024(x3)
  sw x7, 1024(x3)
  lui x6, BUFFER_STRIDE >> 12
  xor x3, x3, x6
  add x4, x4, x6
  srli x6, x6, 1
  add x5, x5, x6
  dead x6, x7, x0, 0
  fmv.w.x f0, x0
  fmv.w.x f1, x0
  fmv.w.x f2, x0
  fmv.w.x f3, x0
  fmv.w.x f4, x0
  fmv.w.x f5, x0
  fmv.w.x f6, x0
  fmv.w.x f7, x0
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
  dead f8, f9, f10, 7
  dead f11, x0, x0, 1

  sw x6, -1024(x3)
  sw x7, 1024(x3)

  # swap buffers, step A by 8 rows of M = 256 and B by 8 rows of N = 128
  lui x6, BUFFER_STRIDE >> 12
  xor x1, x1, x6
  xor x2, x2, x6
  xor x3, x3, x6
  add x4, x4, x6
  srli x6, x6, 1
  add x5, x5, x6
  lw x7, BOUND(x0)
  dead x6, x0, x0, 0
  bar
  bltu x5, x7, tile
  dead x1, x4, x5, 0

  # C[(64 cy + 2 ty + i) * N + 64 cx + 4 tx + j]
  getid x6, ID_ARG
  lw x6, 8(x6)
  getid x7, ID_TID_X
  getid x3, ID_CTA_Y
  srli x1, x7, 4
  slli x3, x3, 5
  add x1, x1, x3
  slli x1, x1, 10
  andi x2, x7, 15
  slli x2, x2, 4
  getid x3, ID_CTA_X
  slli x3, x3, 8
  add x2, x2, x3
  add x1, x1, x2
  add x1, x1, x6
  dead x2, x3, x6, 0
  dead x7, x0, x0, 0
  fsw f0, 0(x1)
  fsw f1, 4(x1)
  fsw f2, 8(x1)
  fsw f3, 12(x1)
  fsw f4, 512(x1)
  fsw f5, 516(x1)
  fsw f6, 520(x1)
  fsw f7, 524(x1)
  dead f0, f1, f2, 7
  dead f3, f4, f5, 7
  dead f6, f7, x1, 3
  exit
