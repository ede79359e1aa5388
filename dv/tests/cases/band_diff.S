// Band difference and sum of two 16-bit hyperspectral bands with saturating add and subtract
#include "case.h"

CASE_BEGIN
  la a1, band_nir
  la a2, band_red
  la a3, result

  // signed and unsigned band difference
  li a0, 64
  vsetvli t0, a0, e16, m2, ta, ma
  vle16.v v2, (a1)
  vle16.v v4, (a2)
  vssub.vv v6, v2, v4
  vse16.v v6, (a3)
  vssubu.vv v8, v2, v4
  addi a3, a3, 128
  vse16.v v8, (a3)
  csrr s0, vxsat
  csrwi vxsat, 0

  // band sum
  vsadd.vv v10, v2, v4
  addi a3, a3, 128
  vse16.v v10, (a3)
  vsaddu.vv v12, v2, v4
  addi a3, a3, 128
  vse16.v v12, (a3)

  // dark offset and gain trim
  li t1, 0x7f00
  vsadd.vx v14, v2, t1
  vssub.vx v16, v4, t1
  vsaddu.vi v18, v2, -7
  vsadd.vi v20, v4, 15
  li t2, 0x0100
  vssubu.vx v22, v2, t2
  addi a3, a3, 128
  vse16.v v14, (a3)
  addi a3, a3, 128
  vse16.v v22, (a3)

  // a short tail at byte width
  li a0, 37
  vsetvli t0, a0, e8, m1, tu, mu
  vle8.v v24, (a1)
  vle8.v v25, (a2)
  vssub.vv v26, v24, v25
  vsaddu.vv v27, v24, v25
  addi a3, a3, 128
  vse8.v v26, (a3)
  csrr s1, vxsat
  CASE_END

  .data
band_nir: random_halves 64, 11
band_red: random_halves 64, 23

  .bss
result: .space 1024
