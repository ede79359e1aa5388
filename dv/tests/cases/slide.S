// Pixel neighbourhood shifts with vslideup and vslidedown, masked and past VLMAX
#include "case.h"

CASE_BEGIN
  la a1, line
  la t6, mask_bits
  li a0, 64
  vsetvli t0, a0, e8, m1, tu, mu
  vle8.v v0, (t6)
  vle8.v v1, (a1)
  vmv.v.i v2, -1
  vslideup.vi v2, v1, 3
  vslidedown.vi v3, v1, 5
  li t1, 63
  vslidedown.vx v4, v1, t1
  li t2, 70
  vslideup.vx v5, v1, t2
  vslidedown.vx v6, v1, t2
  vslideup.vi v7, v1, 1, v0.t
  vslidedown.vi v8, v1, 2, v0.t
  vslidedown.vx v9, v1, x0

  // halfwords at LMUL 2 with a short vl
  li a0, 100
  vsetvli t0, a0, e16, m2, tu, mu
  vle16.v v10, (a1)
  vmv.v.i v12, 0
  li t3, 17
  vslideup.vx v12, v10, t3
  vslidedown.vx v14, v10, t3
  li a0, 40
  vsetvli t0, a0, e16, m2, tu, mu
  vslidedown.vi v16, v10, 31
  vslideup.vi v18, v10, 31, v0.t
  li t4, -1
  vslidedown.vx v20, v10, t4

  // words at LMUL 4
  li a0, 64
  vsetvli t0, a0, e32, m4, tu, mu
  vle32.v v24, (a1)
  vslidedown.vi v28, v24, 30
  vslideup.vi v20, v24, 1
  csrwi vstart, 10
  vslidedown.vi v28, v24, 1
  la a2, result
  vse32.v v28, (a2)
  CASE_END

  .data
line: random_words 64, 314
mask_bits: random_bytes 64, 315

  .bss
result: .space 256
