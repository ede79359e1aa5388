// Complex Q15 multiply-accumulate of 32 samples with a phasor table, and 32-bit high products
#include "case.h"

CASE_BEGIN
  la a1, signal_re
  la a2, signal_im
  la a4, phasor_re
  la a5, phasor_im
  li a0, 32
  vsetvli t0, a0, e16, m1, ta, ma
  csrwi vxrm, 0
  vle16.v v1, (a1)
  vle16.v v2, (a2)
  vle16.v v3, (a4)
  vle16.v v4, (a5)

  // (a + jb)(c + jd) in Q15
  vsmul.vv v5, v1, v3
  vsmul.vv v6, v2, v4
  vssub.vv v7, v5, v6
  vsmul.vv v5, v1, v4
  vsmul.vv v6, v2, v3
  vsadd.vv v8, v5, v6

  // accumulate into the running sums
  la a3, accumulator
  vle16.v v9, (a3)
  addi t1, a3, 64
  vle16.v v10, (t1)
  vsadd.vv v9, v9, v7
  vsadd.vv v10, v10, v8
  vse16.v v9, (a3)
  vse16.v v10, (t1)

  // integer complex product with vmacc and vnmsac
  vmv.v.i v11, 0
  vmv.v.i v12, 0
  vmacc.vv v11, v1, v3
  vnmsac.vv v11, v2, v4
  vmacc.vv v12, v1, v4
  vmacc.vv v12, v2, v3

  // widening complex product
  vwmul.vv v14, v1, v3
  vwmulsu.vv v16, v2, v4
  vwmulu.vx v18, v1, a0

  // 32-bit high products
  vsetvli t0, a0, e32, m2, ta, ma
  la t2, words
  vle32.v v20, (t2)
  addi t2, t2, 128
  vle32.v v22, (t2)
  vmulh.vv v24, v20, v22
  vmulhu.vv v26, v20, v22
  vmulhsu.vv v28, v20, v22
  li t3, -7
  vmulh.vx v30, v20, t3
  vmul.vv v20, v20, v22
  vsmul.vv v22, v20, v22
  CASE_END

  .data
signal_re: random_halves 32, 71
signal_im: random_halves 32, 72
phasor_re: random_halves 32, 73
phasor_im: random_halves 32, 74
accumulator: random_halves 64, 75
words: random_words 64, 76
