/* SGEMM C = A x B for M = 256, N = 128 and any K that is a multiple of 4, small build, with a
   4 x 4 register tile per thread. At 32 registers a warp the small build holds 8 warps, so a
   CTA is 128 threads (two CTAs resident) and computes a 32 x 64 block of C. Thread (tx, ty) =
   (t % 16, t / 16) holds rows ty + 8i and columns tx + 16j. Tiles are 4 k steps deep, because
   a thread has three registers left to carry the next tile's words, and they are staged
   through two shared-memory buffers as in msgemm4x4.S. */
#include "simt.inc"

/* Registers: R = NX + NF = 8 + 24 = 32.
   x1 pa, x2 pb, x3 pst, x4 ga, x5 gb, x6 f22 f23 the next tile's words, x7 the loop bound,
   f0-f15 accumulators (row i, column j in f(4i + j)), f16-f19 the four A values of a k step,
   f20 f21 two of its B values at a time.
   Shared layout of each buffer (buffer 1 at +4096): As[k][r] at 128 + k * 256 + 4r (r < 32),
   Bs[k][c] at 1152 + k * 256 + 4c, and the loop bound in the word at 0. */
.set BUFFER_STRIDE, 4096
.set BOUND, 0

/* One k step: 8 shared loads and 16 FMAs, B values two at a time in f20 and f21 */
.macro kstep k
  flw f16, \k*256(x1)
  flw f20, \k*256(x2)
  flw f17, \k*256+32(x1)
  flw f21, \k*256+64(x2)
  flw f18, \k*256+64(x1)
  flw f19, \k*256+96(x1)
  fmadd.s f0, f16, f20, f0
  fmadd.s f4, f17, f20, f4
  fmadd.s f1, f16, f21, f1
  fmadd.s f5, f17, f21, f5
  fmadd.s f8, f18, f20, f8
  fmadd.s f12, f19, f20, f12
  fmadd.s f9, f18, f21, f9
  fmadd.s f13, f19, f21, f13
  flw f20, \k*256+128(x2)
  flw f21, \k*256+192(x2)
  fmadd.s f2, f16, f20, f2
  fmadd.s f6, f17, f20, f6
  fmadd.s f3, f16, f21, f3
  fmadd.s f7, f17, f21, f7
  fmadd.s f10, f18, f20, f10
  fmadd.s f14, f19, f20, f14
  fmadd.s f11, f18, f21, f11
  fmadd.s f15, f19, f21, f15
.endm

  .section .text.start
  .globl _start
_start:
  getid x6, ID_ARG
  getid x7, ID_TID_X

  # gb = B + ((t / 32) * N + 64 cx + t % 32) * 4
  getid x3, ID_CTA_X
  lw x5, 4(x6)
  srli x1, x7, 5
  lw x2, 16(x6)
  mul x1, x1, x2
  slli x3, x3, 6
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

  # loop bound: at the end of tile i gb points at tile i + 2, past B + (K + 4) * N * 4 after the last
  lw x1, 12(x6)
  addi x1, x1, 4
  lw x2, 16(x6)
  mul x1, x1, x2
  slli x1, x1, 2
  lw x2, 4(x6)
  add x1, x1, x2
  sw x1, BOUND(x0)

  # pst = 640 + 4 (t + 32 (t / 32)), pa = 128 + 4 (t / 16), pb = 1152 + 4 (t % 16)
  srli x1, x7, 5
  slli x1, x1, 5
  add x3, x7, x1
  slli x3, x3, 2
  addi x3, x3, 640
  srli x1, x7, 4
  slli x1, x1, 2
  addi x1, x1, 128
  andi x2, x7, 15
  slli x2, x2, 2
  addi x2, x2, 1152

  # first tile into buffer 0: row t / 32 of each tile, word t % 32 of A, t % 32 and 32 + t % 32 of B
  lw x6, 0(x4)
  flw f22, 0(x5)
  flw f23, 128(x5)
  sw x6, -512(x3)
  fsw f22, 512(x3)
  fsw f23, 640(x3)
  lui x6, BUFFER_STRIDE >> 12
  xor x3, x3, x6
  add x4, x4, x6
  srli x6, x6, 1
  add x5, x5, x6
  dead x6, x7, x0, 0
  dead f22, f23, x0, 3
  fmv.w.x f0, x0
  fmv.w.x f1, x0
  fmv.w.x f2, x0
  fmv.w.x f3, x0
  fmv.w.x f4, x0
  fmv.w.x f5, x0
  fmv.w.x f6, x0
  fmv.w.x f7, x0
  fmv.w.x f8, x0
  fmv.w.x f9, x0
  fmv.w.x f10, x0
  fmv.w.x f11, x0
  fmv.w.x f12, x0
  fmv.w.x f13, x0
  fmv.w.x f14, x0
  fmv.w.x f15, x0
  bar

tile:
  # next tile's words, needed only after this tile is computed
  lw x6, 0(x4)
  flw f22, 0(x5)
  flw f23, 128(x5)
  dead x7, x0, x0, 0

  kstep 0
  kstep 1
  kstep 2
  kstep 3
  dead f16, f17, f18, 7
  dead f19, f20, f21, 7

  sw x6, -512(x3)
  fsw f22, 512(x3)
  fsw f23, 640(x3)

  # swap buffers, step A by 4 rows of M = 256 and B by 4 rows of N = 128
  lui x6, BUFFER_STRIDE >> 12
  xor x1, x1, x6
  xor x2, x2, x6
  xor x3, x3, x6
  add x4, x4, x6
  srli x6, x6, 1
  add x5, x5, x6
  lw x7, BOUND(x0)
  dead x6, f22, f23, 6
  bar
  bltu x5, x7, tile
  dead x1, x4, x5, 0

  # C[(32 cy + ty + 8i) * N + 64 cx + tx + 16j]
  getid x6, ID_ARG
  lw x6, 8(x6)
  getid x7, ID_TID_X
  getid x3, ID_CTA_Y
  srli x1, x7, 4
  slli x3, x3, 5
  add x1, x1, x3
  slli x1, x1, 9
  andi x2, x7, 15
  getid x3, ID_CTA_X
  slli x3, x3, 6
  add x2, x2, x3
  slli x2, x2, 2
  add x1, x1, x2
  add x1, x1, x6
  dead x3, x6, x7, 0
  lui x2, 1
  fsw f0, 0(x1)
  fsw f1, 64(x1)
  fsw f2, 128(x1)
  fsw f3, 192(x1)
  add x1, x1, x2
  fsw f4, 0(x1)
  fsw f5, 64(x1)
  fsw f6, 128(x1)
  fsw f7, 192(x1)
  add x1, x1, x2
  fsw f8, 0(x1)
  fsw f9, 64(x1)
  fsw f10, 128(x1)
  fsw f11, 192(x1)
  add x1, x1, x2
  fsw f12, 0(x1)
  fsw f13, 64(x1)
  fsw f14, 128(x1)
  fsw f15, 192(x1)
  dead f0, f1, f2, 7
  dead f3, f4, f5, 7
  dead f6, f7, f8, 7
  dead f9, f10, f11, 7
  dead f12, f13, f14, 7
  dead f15, x1, x2, 1
  exit
