// Ratio of two 12-bit hyperspectral bands from widening sums of their difference and sum, strip-mined
#include "case.h"

CASE_BEGIN
  la a1, band_a
  la a2, band_b
  la a3, result
  li a0, 300
  li t3, 0x0fff
  li t4, 17
  li t5, 0x0400

  // running sums in 32-bit element 0
  vsetivli t0, 1, e32, m1, ta, ma
  vmv.s.x v24, zero
  vmv.s.x v25, zero
  vmv.s.x v26, zero
  li t1, -1
  vmv.s.x v27, t1

strip:
  vsetvli t0, a0, e16, m4, ta, ma
  vle16.v v4, (a1)
  vle16.v v8, (a2)
  vand.vx v4, v4, t3
  vand.vx v8, v8, t3

  // gain trim of band b by 17/16
  vmul.vx v8, v8, t4
  vsrl.vi v8, v8, 4

  // difference and sum, summed over the scene and over bright pixels
  vsub.vv v12, v4, v8
  vadd.vv v16, v4, v8
  vwredsum.vs v24, v12, v24
  vwredsumu.vs v25, v16, v25
  vmsgtu.vx v0, v16, t5
  vwredsum.vs v26, v12, v26, v0.t
  vredminu.vs v27, v16, v27

  slli t1, t0, 1
  add a1, a1, t1
  add a2, a2, t1
  sub a0, a0, t0
  bnez a0, strip

  // ratio in Q8 on the scalar side
  vsetivli t0, 1, e32, m1, ta, ma
  vmv.x.s s0, v24
  vmv.x.s s1, v25
  vmv.x.s s2, v26
  vsetivli t0, 1, e16, m1, ta, ma
  vmv.x.s s3, v27
  slli t1, s0, 8
  div s4, t1, s1
  sw s0, 0(a3)
  sw s1, 4(a3)
  sw s2, 8(a3)
  sw s3, 12(a3)
  sw s4, 16(a3)
  CASE_END

  .data
band_a: random_halves 300, 515
band_b: random_halves 300, 616

  .bss
result: .space 32
