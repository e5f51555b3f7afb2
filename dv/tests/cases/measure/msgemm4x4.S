/* SGEMM C = A x B for M = 256, N = 128 and any K that is a multiple of 8, large build, with a
   4 x 4 register tile per thread. A CTA of 256 threads computes a 64 x 64 block of C, and thread
   (tx, ty) = (t % 16, t / 16) holds rows ty + 16i and columns tx + 16j, so that each shared load
   of an A or B value is a broadcast without bank conflicts. A is column-major, as in msgemm.S.
   Tiles of 8 k steps are staged through two shared-memory buffers, and the next tile's global
   loads are issued before the current tile is computed. */
#include "simt.inc"

/* Registers: R = NX + NF = 8 + 24 = 32, which leaves room for 32 resident warps (4 CTAs).
   x1 pa, x2 pb (shared read pointers), x3 pst (shared store pointer),
   x4 ga, x5 gb (global pointers of the next tile), x6 x7 f22 f23 the next tile's words,
   f0-f15 accumulators (row i, column j in f(4i + j)), f16-f19 the four A values of a k step,
   f20 f21 two of its B values at a time.
   Shared layout of each buffer (buffer 1 at +8192): As[k][r] at 128 + k * 256 + 4r,
   Bs[k][c] at 2176 + k * 256 + 4c, and the loop bound in the word at 0, in reach of x0. */
.set BUFFER_STRIDE, 8192
.set BOUND, 0

/* One k step: 8 shared loads and 16 FMAs. The second pair of B values reuses f20 and f21, so
   the six operands of a step stay in the six RFC entries of the warp. */
.macro kstep k
  flw f16, \k*256(x1)
  flw f20, \k*256(x2)
  flw f17, \k*256+64(x1)
  flw f21, \k*256+64(x2)
  flw f18, \k*256+128(x1)
  flw f19, \k*256+192(x1)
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

  # ga = A + ((t / 32) * M + 64 cy + t % 32) * 4
  getid x3, ID_CTA_Y
  lw x4, 0(x6)
  srli x1, x7, 5
  lw x2, 20(x6)
  mul x1, x1, x2
  slli x3, x3, 6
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

  # pst = 1152 + 4 (t + 32 (t / 32)), pa = 128 + 4 (t / 16), pb = 2176 + 4 (t % 16)
  srli x1, x7, 5
  slli x1, x1, 5
  add x3, x7, x1
  slli x3, x3, 2
  addi x3, x3, 1152
  srli x1, x7, 4
  slli x1, x1, 2
  addi x1, x1, 128
  andi x2, x7, 15
  slli x2, x2, 2
  addi x2, x2, 2047
  addi x2, x2, 129

  # first tile into buffer 0: row t / 32 of each tile, words t % 32 and 32 + t % 32
  lw x6, 0(x4)
  lw x7, 128(x4)
  flw f22, 0(x5)
  flw f23, 128(x5)
  sw x6, -1024(x3)
  sw x7, -896(x3)
  fsw f22, 1024(x3)
  fsw f23, 1152(x3)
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
  lw x7, 128(x4)
  flw f22, 0(x5)
  flw f23, 128(x5)

  kstep 0
  kstep 1
  kstep 2
  kstep 3
  kstep 4
  kstep 5
  kstep 6
  kstep 7
  dead f16, f17, f18, 7
  dead f19, f20, f21, 7

  sw x6, -1024(x3)
  sw x7, -896(x3)
  fsw f22, 1024(x3)
  fsw f23, 1152(x3)

  # swap buffers, step A by 8 rows of M = 256 and B by 8 rows of N = 128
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

  # C[(64 cy + ty + 16i) * N + 64 cx + tx + 16j]
  getid x6, ID_ARG
  lw x6, 8(x6)
  getid x7, ID_TID_X
  getid x3, ID_CTA_Y
  srli x1, x7, 4
  slli x3, x3, 6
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
  lui x2, 2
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
